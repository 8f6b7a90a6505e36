// ============================================================================
// tb_gates.sv : gate-level reset and step testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_gates;

  localparam real CLOCK_NS     = 2.5;
  localparam int  RESET_CYCLES = 20;
  localparam int  WATCH_CYCLES = 600;
  localparam int  READ_LATENCY = 60;
  localparam int  STEP_TIMEOUT = 200000;
  localparam int  MAX_READS    = 16;

  // ==========================================================================
  // Clock, reset and the block
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLOCK_NS / 2) clk = ~clk;

  logic [ 11:0] s_axil_awaddr;
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [ 31:0] s_axil_wdata;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [ 11:0] s_axil_araddr;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready;

  logic [  3:0] m_axi_arid;
  logic [ 63:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic [  3:0] m_axi_arqos;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  3:0] m_axi_awid;
  logic [ 63:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic [  3:0] m_axi_awqos;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [511:0] m_axi_wdata;
  logic [ 63:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic         m_axis_grid_tvalid;
  logic [511:0] m_axis_grid_tdata;
  logic [ 27:0] m_axis_grid_tuser;
  logic         m_axis_grid_tlast;
  logic         irq;

  vmd_top dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (3'd0),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (4'hF),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (3'd0),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axis_grid_tvalid(m_axis_grid_tvalid),
      .m_axis_grid_tready(1'b1),
      .m_axis_grid_tdata (m_axis_grid_tdata),
      .m_axis_grid_tuser (m_axis_grid_tuser),
      .m_axis_grid_tlast (m_axis_grid_tlast),
      .irq               (irq)
  );

  // ==========================================================================
  // Memory behind the AXI4 port
  // ==========================================================================
  logic [511:0] memory[longint unsigned];
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [511:0] read_beat(longint unsigned address);
    return memory.exists(address >> 6) ? memory[address>>6] : '0;
  endfunction

  // Read bursts are answered in order of their addresses, each after a fixed
  // latency.
  typedef struct {
    logic [3:0]  id;
    logic [63:0] address;
    int          beats;
    longint      due;
  } read_burst_t;

  read_burst_t reads[$];
  int          read_sent = 0;

  assign m_axi_arready = rst_n && reads.size() < MAX_READS;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      read_sent <= 0;
      m_axi_rvalid <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        reads.push_back('{m_axi_arid, m_axi_araddr, int'(m_axi_arlen) + 1, cycle + READ_LATENCY});
      end
      if (m_axi_rvalid && m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
        if (m_axi_rlast) begin
          void'(reads.pop_front());
          read_sent <= 0;
        end else begin
          read_sent <= read_sent + 1;
        end
      end else if (!m_axi_rvalid && reads.size() > 0 && reads[0].due <= cycle) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid    <= reads[0].id;
        m_axi_rdata  <= read_beat(reads[0].address + 64 * read_sent);
        m_axi_rresp  <= 2'd0;
        m_axi_rlast  <= read_sent == reads[0].beats - 1;
      end
    end
  end

  // Writes: one burst at a time, response after the last beat
  logic        write_open = 1'b0;
  logic [3:0]  write_id;
  logic [63:0] write_address;

  assign m_axi_awready = rst_n && !write_open && !m_axi_bvalid;
  assign m_axi_wready  = rst_n && write_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_open   <= 1'b0;
      m_axi_bvalid <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        write_open    <= 1'b1;
        write_id      <= m_axi_awid;
        write_address <= m_axi_awaddr;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        logic [511:0] beat;
        beat = read_beat(write_address);
        for (int k = 0; k < 64; k++) begin
          if (m_axi_wstrb[k]) beat[8*k+:8] = m_axi_wdata[8*k+:8];
        end
        memory[write_address>>6] = beat;
        write_address <= write_address + 64;
        if (m_axi_wlast) begin
          write_open   <= 1'b0;
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= write_id;
          m_axi_bresp  <= 2'd0;
        end
      end
      if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 1'b0;
    end
  end

  // ==========================================================================
  // Register port
  // ==========================================================================
  // Valid and ready are sampled at the falling edge, where they are settled
  // for the rising edge that completes the transfer.
  task automatic register_write(input logic [11:0] address, input logic [31:0] value);
    logic address_taken;
    logic data_taken;
    logic response_taken;
    @(negedge clk);
    s_axil_awaddr  = address;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = value;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    response_taken = 1'b0;
    while (s_axil_awvalid || s_axil_wvalid || !response_taken) begin
      address_taken  = s_axil_awvalid && s_axil_awready;
      data_taken     = s_axil_wvalid && s_axil_wready;
      response_taken = s_axil_bvalid && s_axil_bready;
      if (response_taken && s_axil_bresp != 2'd0) begin
        $display("CASE short_step fail response %0d to a write of 0x%03x", s_axil_bresp, address);
      end
      @(negedge clk);
      if (address_taken) s_axil_awvalid = 1'b0;
      if (data_taken) s_axil_wvalid = 1'b0;
    end
    s_axil_bready = 1'b0;
  endtask

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  function automatic string unknown_controls();
    string names = "";
    if ($isunknown(s_axil_awready)) names = {names, " s_axil_awready"};
    if ($isunknown(s_axil_wready)) names = {names, " s_axil_wready"};
    if ($isunknown(s_axil_bvalid)) names = {names, " s_axil_bvalid"};
    if ($isunknown(s_axil_arready)) names = {names, " s_axil_arready"};
    if ($isunknown(s_axil_rvalid)) names = {names, " s_axil_rvalid"};
    if ($isunknown(m_axi_arvalid)) names = {names, " m_axi_arvalid"};
    if ($isunknown(m_axi_rready)) names = {names, " m_axi_rready"};
    if ($isunknown(m_axi_awvalid)) names = {names, " m_axi_awvalid"};
    if ($isunknown(m_axi_wvalid)) names = {names, " m_axi_wvalid"};
    if ($isunknown(m_axi_bready)) names = {names, " m_axi_bready"};
    if ($isunknown(m_axis_grid_tvalid)) names = {names, " m_axis_grid_tvalid"};
    if ($isunknown(irq)) names = {names, " irq"};
    if ($isunknown(s_axil_bresp)) names = {names, " s_axil_bresp"};
    if ($isunknown(s_axil_rresp)) names = {names, " s_axil_rresp"};
    if ($isunknown(m_axi_arid)) names = {names, " m_axi_arid"};
    if ($isunknown(m_axi_arlen)) names = {names, " m_axi_arlen"};
    if ($isunknown(m_axi_arsize)) names = {names, " m_axi_arsize"};
    if ($isunknown(m_axi_arburst)) names = {names, " m_axi_arburst"};
    if ($isunknown(m_axi_arlock)) names = {names, " m_axi_arlock"};
    if ($isunknown(m_axi_arcache)) names = {names, " m_axi_arcache"};
    if ($isunknown(m_axi_arprot)) names = {names, " m_axi_arprot"};
    if ($isunknown(m_axi_arqos)) names = {names, " m_axi_arqos"};
    if ($isunknown(m_axi_awid)) names = {names, " m_axi_awid"};
    if ($isunknown(m_axi_awlen)) names = {names, " m_axi_awlen"};
    if ($isunknown(m_axi_awsize)) names = {names, " m_axi_awsize"};
    if ($isunknown(m_axi_awburst)) names = {names, " m_axi_awburst"};
    if ($isunknown(m_axi_awlock)) names = {names, " m_axi_awlock"};
    if ($isunknown(m_axi_awcache)) names = {names, " m_axi_awcache"};
    if ($isunknown(m_axi_awprot)) names = {names, " m_axi_awprot"};
    if ($isunknown(m_axi_awqos)) names = {names, " m_axi_awqos"};
    if ($isunknown(m_axi_wstrb)) names = {names, " m_axi_wstrb"};
    if ($isunknown(m_axi_wlast)) names = {names, " m_axi_wlast"};
    if ($isunknown(m_axis_grid_tlast)) names = {names, " m_axis_grid_tlast"};
    return names;
  endfunction

  function automatic logic handshakes_quiet();
    return {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, m_axi_arvalid,
            m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axis_grid_tvalid, irq} === '0;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  string  folder;
  string  in_reset;
  string  after_reset;
  int     file;
  longint address;
  logic [511:0] data;
  int     offset;
  int     value;
  int     beats;
  longint start;
  longint started;

  initial begin
    if (!$value$plusargs("CASE_DIR=%s", folder)) folder = ".";
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_araddr  = '0;
    s_axil_wdata   = '0;

    file = $fopen({folder, "/memory.hex"}, "r");
    while ($fscanf(file, "%h %h\n", address, data) == 2) memory[address>>6] = data;
    $fclose(file);

    // Reset from unknown state, then the clear sweep
    in_reset = "";
    after_reset = "";
    repeat (RESET_CYCLES) @(posedge clk);
    #(CLOCK_NS / 4);
    if (!handshakes_quiet()) in_reset = " handshakes-not-low";
    in_reset = {in_reset, unknown_controls()};
    @(negedge clk);
    rst_n = 1'b1;
    for (int k = 1; k <= WATCH_CYCLES; k++) begin
      @(posedge clk);
      #(CLOCK_NS / 4);
      if (after_reset == "" && unknown_controls() != "") begin
        after_reset = $sformatf(" from-cycle-%0d:%s", k, unknown_controls());
      end
    end
    if (in_reset == "" && after_reset == "") begin
      $display("CASE reset_from_unknown pass");
    end else begin
      $display("CASE reset_from_unknown fail in-reset:%s after-reset:%s", in_reset == "" ? " none" : in_reset,
               after_reset == "" ? " none" : after_reset);
    end

    // Registers and doorbell, then the fence interrupt
    started = cycle;
    file = $fopen({folder, "/registers.hex"}, "r");
    while ($fscanf(file, "%h %h\n", offset, value) == 2) register_write(offset[11:0], value);
    $fclose(file);
    start = cycle;
    while (irq !== 1'b1 && cycle - start < STEP_TIMEOUT) @(posedge clk);
    if (irq !== 1'b1) begin
      $display("CASE short_step fail no interrupt within %0d cycles", STEP_TIMEOUT);
    end else begin
      $display("CASE short_step pass fence interrupt %0d cycles after the first register write",
               cycle - started);
    end

    file = $fopen({folder, "/store.hex"}, "r");
    void'($fscanf(file, "%h %h\n", address, beats));
    $fclose(file);
    file = $fopen({folder, "/dump.hex"}, "w");
    for (int k = 0; k < beats; k++) begin
      $fdisplay(file, "%016x %0128x", address + 64 * k, read_beat(address + 64 * k));
    end
    $fclose(file);
    $finish;
  end

endmodule
