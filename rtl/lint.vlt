// ============================================================================
// lint.vlt : lint waivers
// ============================================================================
`verilator_config

// Shared definitions
// Every module includes the whole of this file, so most of its localparams go
// unused in any one module. The -match keeps the waiver on every inclusion,
// where a waiver by file alone missed all but some of them.
lint_off -rule UNUSEDPARAM -file "*vmd_defs.vh" -match "*"
// Each RAM wrapper tiles onto its own macro kinds, so the names of the other
// kinds go unused there.
lint_off -rule UNUSEDPARAM -file "*vmd_ram_macros.vh" -match "*"

// Force pipeline
// The energy products are 64 bits wide, so their limit never acts and its
// flag is left unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_force_pipe.v" -match "*'energy_saturated'*"

// Memory DMA
// Beats are counted per read slot, so RLAST is only checked by the bound
// checker, and every write uses ID 0, so BID is never compared.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_dma.v" -match "*'m_axi_rlast'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_dma.v" -match "*'m_axi_bid'*"
// A descriptor, list, import or builder beat is taken only when its buffer has
// room for it and the beat in flight, so the buffer ready is read by the bound
// checker alone.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_dma_clients.v" -match "*'desc_buf_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_dma_clients.v" -match "*'list_buf_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_dma_clients.v" -match "*'hidx_buf_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_dma_clients.v" -match "*'hrec_buf_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_dma_clients.v" -match "*'brd_buf_ready'*"
// ntypes (ntypes + 1) is even and below 2^13, because the descriptor engine
// refuses more than 64 types, so its lowest and highest bits are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_dma_clients.v" -match "*'type_pairs'*"
// The read slots bound the occupancy of each delivery order FIFO, so its
// ready and count are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_dma_rd.v" -match "*'order_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_dma_rd.v" -match "*'order_count'*"

// Descriptor engine
// The load flag stays set until a load ends, also through a drain, and only
// the bound checker reads it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_desc_engine.v" -match "*'load_active'*"
// The import flag is read only by the bound checker and the proof of the
// import's exclusion.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_desc_engine.v" -match "*'import_active'*"
