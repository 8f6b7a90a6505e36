../../../rtl/vmd_ram_1rw.v
../../../rtl/vmd_fifo.v
../../../rtl/vmd_pipe_delay.v
../../../rtl/vmd_pipe_geom.v
../../../rtl/vmd_kernel_lane_step.v
../../../rtl/vmd_kernel_lane.v
../../../rtl/vmd_type_table.v
../../../rtl/vmd_pipe_kmul.v
../../../rtl/vmd_pipe_lanesum.v
../../../rtl/vmd_pipe_force.v
../../../rtl/vmd_pipe_virial.v
../../../rtl/vmd_pipe_acc64.v
../../../rtl/vmd_pipe_groups.v
../../../rtl/vmd_pipe_isum.v
../../../rtl/vmd_force_pipe.v
tb_force_pipe.v
