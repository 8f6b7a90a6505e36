# ============================================================================
# tests.mk : cocotb test modules
# ============================================================================
# Each line names a module dv/tests/test_<name>.py, its toplevel, its build
# and any further sources, with paths from the repository root:
#
#   TEST_<name> := <toplevel> <small|large|unit> [list.f | file.v | file.sv ...]
#
# A small or large module compiles that build's file list. A unit module
# compiles only the sources given, such as a wrapper in dv/tests/hdl and the
# unit's RTL. A file list is read with paths relative to the list itself. The
# checkers are compiled into every module, and rtl is on the include path.
# START_<name> := random starts the module from a random state drawn from SEED
# instead of from unknown values.
# TIMEOUT_SCALE_<name> := N gives the module N times the time limit of the
# others, which is set to at least three times the module's time in a full
# run of the check target. A module that outgrows it is split.

# name                 toplevel             build  sources
TEST_prim_fifo             := tb_prim_fifo      unit   dv/tests/hdl/tb_prim_fifo.v rtl/vmd_fifo.v
TEST_prim_arb              := tb_prim_arb       unit   dv/tests/hdl/tb_prim_arb.v rtl/vmd_rr_arb.v
TEST_prim_ram_1rw          := tb_prim_ram_1rw   unit   dv/tests/hdl/tb_prim_ram_1rw.v rtl/vmd_ram_1rw.v
TEST_prim_ram_1r1w         := tb_prim_ram_1r1w  unit   dv/tests/hdl/tb_prim_ram_1r1w.v rtl/vmd_ram_1r1w.v
TEST_prim_ram_1rw_macros   := tb_prim_ram_1rw   unit   dv/tests/hdl/tb_prim_macros.f dv/tests/hdl/tb_prim_ram_1rw.v rtl/vmd_ram_1rw.v
TEST_prim_ram_1r1w_macros  := tb_prim_ram_1r1w  unit   dv/tests/hdl/tb_prim_macros.f dv/tests/hdl/tb_prim_ram_1r1w.v rtl/vmd_ram_1r1w.v
TEST_atom_store            := vmd_atom_store    unit   rtl/vmd_atom_store.v rtl/vmd_ram_1rw.v
TEST_atom_store_large      := tb_atom_store_large unit dv/tests/hdl/tb_atom_store_large.v rtl/vmd_atom_store.v rtl/vmd_ram_1rw.v
TEST_regs                  := tb_regs           unit   dv/tests/hdl/tb_regs.v rtl/vmd_regs.v
START_prim_fifo            := random
START_prim_arb             := random
START_atom_store           := random
TEST_dma                   := vmd_dma           unit   rtl/vmd_dma.v rtl/vmd_dma_rd.v rtl/vmd_dma_clients.v rtl/vmd_dma_wr.v rtl/vmd_fifo.v rtl/vmd_rr_arb.v rtl/vmd_ram_1r1w.v
START_dma                  := random
TEST_gather_sched          := tb_gather_sched   unit   dv/tests/hdl/tb_gather_sched.v rtl/vmd_rr_arb.v rtl/vmd_gather_sched_window.v rtl/vmd_gather_sched_bank.v rtl/vmd_gather_sched.v
START_gather_sched         := random
TEST_top_regs              := vmd_top           small
TEST_top_ring              := vmd_top           small
TEST_top_store             := vmd_top           small
TEST_top_step              := vmd_top           small
TEST_top_step_large        := vmd_top           large
TIMEOUT_SCALE_top_step_large := 2
TEST_top_triclinic         := vmd_top           small
TEST_top_triclinic_step    := vmd_top           small
TEST_top_triclinic_large   := vmd_top           large
TIMEOUT_SCALE_top_triclinic_large := 2
TEST_top_order             := vmd_top           small
TEST_top_overlap           := vmd_top           small
TEST_top_perf              := vmd_top           small
TEST_top_corners           := vmd_top           small
TEST_top_abort             := vmd_top           small
TIMEOUT_SCALE_top_abort    := 2
TEST_top_errors            := vmd_top           small
TEST_top_reset             := vmd_top           small
START_top_reset            := random
TEST_top_macros            := vmd_top           small  dv/tests/hdl/tb_prim_macros.f
TEST_top_random            := vmd_top           small
TEST_top_mix               := vmd_top           small
TEST_top_mix_large         := vmd_top           large
TEST_top_mix_fresh         := vmd_top           small
TEST_top_mix_faults        := vmd_top           small
TEST_top_mix_faults_decode := vmd_top           small
TEST_top_mix_faults_aborts := vmd_top           small
TEST_top_mix_faults_large  := vmd_top           large
TEST_scatter               := tb_scatter        unit   dv/tests/hdl/tb_scatter.v rtl/vmd_scatter.v rtl/vmd_accum_bank.v rtl/vmd_fifo.v rtl/vmd_rr_arb.v rtl/vmd_ram_1r1w.v
START_scatter              := random
TEST_reduce                := tb_reduce         unit   dv/tests/hdl/tb_reduce.v rtl/vmd_reduce.v
START_reduce               := random
TEST_force_pipe            := tb_force_pipe     unit   dv/tests/hdl/tb_force_pipe.f
START_force_pipe           := random
TEST_list_streamer         := vmd_list_streamer unit   rtl/vmd_list_streamer.v rtl/vmd_list_streamer_parse.v rtl/vmd_list_streamer_deal.v rtl/vmd_jfifo.v rtl/vmd_fifo.v
START_list_streamer        := random
TEST_desc_engine           := tb_desc_engine    unit   dv/tests/hdl/tb_desc_engine.v rtl/vmd_desc_engine.v rtl/vmd_desc_engine_fetch.v rtl/vmd_desc_engine_runset.v rtl/vmd_desc_engine_errmap.v rtl/vmd_desc_engine_runs.v rtl/vmd_desc_engine_jobs.v rtl/vmd_desc_engine_seq.v
START_desc_engine          := random
TIMEOUT_SCALE_desc_engine  := 2
START_regs                 := random
TEST_list_streamer_large   := tb_list_streamer_large unit dv/tests/hdl/tb_list_streamer_large.v rtl/vmd_list_streamer.v rtl/vmd_list_streamer_parse.v rtl/vmd_list_streamer_deal.v rtl/vmd_jfifo.v rtl/vmd_fifo.v
START_list_streamer_large  := random
TEST_halo_import           := vmd_halo_import   unit   rtl/vmd_halo_import.v rtl/vmd_fifo.v rtl/vmd_ram_1r1w.v
START_halo_import          := random
TEST_dma_import            := vmd_dma           unit   rtl/vmd_dma.v rtl/vmd_dma_rd.v rtl/vmd_dma_clients.v rtl/vmd_dma_wr.v rtl/vmd_fifo.v rtl/vmd_rr_arb.v rtl/vmd_ram_1r1w.v
START_dma_import           := random
TEST_dma_build             := vmd_dma           unit   rtl/vmd_dma.v rtl/vmd_dma_rd.v rtl/vmd_dma_clients.v rtl/vmd_dma_wr.v rtl/vmd_fifo.v rtl/vmd_rr_arb.v rtl/vmd_ram_1r1w.v
START_dma_build            := random
TEST_top_halo              := vmd_top           small
TIMEOUT_SCALE_top_halo     := 2
TEST_top_halo_import       := vmd_top           small
TIMEOUT_SCALE_top_halo_import := 2
TEST_top_halo_decomp       := vmd_top           small
TEST_top_halo_decomp_large := vmd_top           large
TIMEOUT_SCALE_top_halo_decomp_large := 2
TEST_list_builder_filter   := vmd_list_builder_filter unit rtl/vmd_list_builder_filter.v rtl/vmd_list_builder_lane.v
START_list_builder_filter  := random
TEST_top_build             := vmd_top           small
TIMEOUT_SCALE_top_build    := 2
TEST_top_build_lists       := vmd_top           small
TIMEOUT_SCALE_top_build_lists := 2
TEST_top_build_errors      := vmd_top           small
TIMEOUT_SCALE_top_build_errors := 2
TEST_top_build_decomp      := vmd_top           small
TEST_top_build_decomp_large := vmd_top           large
TEST_top_build_full        := vmd_top           small
TEST_top_build_full_large  := vmd_top           large
TEST_list_builder_walk       := vmd_list_builder_walk unit rtl/vmd_list_builder_walk.v rtl/vmd_list_builder_cells.v rtl/vmd_list_builder_chunks.v rtl/vmd_fifo.v rtl/vmd_ram_1r1w.v
START_list_builder_walk      := random
TEST_list_builder_walk_large := tb_list_builder_walk_large unit dv/tests/hdl/tb_list_builder_walk_large.v rtl/vmd_list_builder_walk.v rtl/vmd_list_builder_cells.v rtl/vmd_list_builder_chunks.v rtl/vmd_fifo.v rtl/vmd_ram_1r1w.v
TEST_list_builder_pack     := vmd_list_builder_pack unit rtl/vmd_list_builder_pack.v rtl/vmd_list_builder_excl.v rtl/vmd_list_builder_out.v rtl/vmd_fifo.v rtl/vmd_ram_1r1w.v
START_list_builder_pack    := random
TEST_list_builder_pack_large := tb_list_builder_pack_large unit dv/tests/hdl/tb_list_builder_pack_large.v rtl/vmd_list_builder_pack.v rtl/vmd_list_builder_excl.v rtl/vmd_list_builder_out.v rtl/vmd_fifo.v rtl/vmd_ram_1r1w.v
START_list_builder_pack_large := random
TEST_list_builder_filter_large := tb_list_builder_filter_large unit dv/tests/hdl/tb_list_builder_filter_large.v rtl/vmd_list_builder_filter.v rtl/vmd_list_builder_lane.v
START_list_builder_filter_large := random
TEST_spread_calc           := vmd_spread_calc   unit   rtl/vmd_spread_calc.v rtl/vmd_spread_weights.v rtl/vmd_spread_prod.v rtl/vmd_spread_remainder.v
START_spread_calc          := random
TEST_top_spread            := vmd_top           small
TEST_top_spread_large      := vmd_top           large
TIMEOUT_SCALE_top_spread_large := 2
TEST_top_spread_full       := vmd_top           small
TEST_top_spread_full_large := vmd_top           large
TEST_top_groups            := vmd_top           small
TEST_top_groups_store      := vmd_top           small
TIMEOUT_SCALE_top_groups_store := 2
TEST_top_groups_full       := vmd_top           small
TEST_top_groups_full_large := vmd_top           large
