// ============================================================================
// vmd_regs_chk.sv : assertions for the register block
// ============================================================================

module vmd_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        irq,
    input logic [16:0] ring_size,
    input logic [15:0] ring_tail,
    input logic        ring_tail_write,
    input logic        abort_req,
    input logic        status_abort_busy,
    input logic        err_set,
    input logic        err_clear,
    input logic        irq_fence_set,
    input logic        irq_abort_set,
    input logic        flag_clamp_set,
    input logic        flag_sat_set,
    input logic [ 2:0] irq_status,
    input logic [ 2:0] irq_enable,
    input logic [ 1:0] flags,
    input logic        aw_full,
    input logic        w_full,
    input logic        cnt_clear,
    input logic [31:0] cnt_busy,
    input logic [31:0] cnt_run,
    input logic [31:0] cnt_issue,
    input logic [31:0] cnt_bank,
    input logic [31:0] cnt_empty,
    input logic [31:0] cnt_credit,
    input logic [31:0] gap_max,
    input logic [31:0] grid_size,
    input logic [31:0] grid_ctrl,
    input logic [31:0] home_lo,
    input logic [31:0] home_hi,
    input logic [31:0] list_cutoff2
);

  // Reset: every VALID and READY output and irq low in each reset cycle
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready &&
      !s_axil_rvalid && !irq);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Known outputs
  a_known :
  assert property (!$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        irq,
        ring_tail_write,
        abort_req,
        grid_size,
        grid_ctrl,
        home_lo,
        home_hi,
        list_cutoff2
      }
  ));
  a_resp_known :
  assert property (s_axil_bvalid |-> !$isunknown(s_axil_bresp));
  a_rdata_known :
  assert property (s_axil_rvalid |-> !$isunknown({s_axil_rdata, s_axil_rresp}));

  // Responses held until taken
  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_b_legal :
  assert property (s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10});
  a_r_legal :
  assert property (s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10});

  // One write and one read at a time
  a_aw_slot :
  assert property (s_axil_awready |-> !aw_full);
  a_w_slot :
  assert property (s_axil_wready |-> !w_full);
  a_one_read :
  assert property (s_axil_arready |-> !s_axil_rvalid);
  a_b_follows_write :
  assert property (s_axil_bvalid && s_axil_bready |=> !s_axil_bvalid);

  // Doorbell and abort pulses
  a_abort_pulse :
  assert property (abort_req |=> !abort_req);
  a_tail_pulse :
  assert property (ring_tail_write |=> !ring_tail_write);
  a_abort_tail :
  assert property (abort_req |-> ring_tail == '0);
  a_abort_not_busy :
  assert property (abort_req |-> !status_abort_busy);
  a_size_legal :
  assert property (ring_size >= 17'd2 && ring_size <= 17'd65536 && !ring_size[0]);

  // Interrupt
  a_irq_level :
  assert property (irq == |(irq_status & irq_enable));
  a_fence_sticky :
  assert property (irq_fence_set |=> irq_status[0]);
  a_error_sticky :
  assert property (err_set |=> irq_status[1]);
  a_abort_sticky :
  assert property (irq_abort_set |=> irq_status[2]);
  a_flag_clamp :
  assert property (flag_clamp_set |=> flags[0]);
  a_flag_sat :
  assert property (flag_sat_set |=> flags[1]);
  a_err_exclusive :
  assert property (!(err_set && err_clear));

  // Counters only grow between clears
  a_cnt_busy :
  assert property (!cnt_clear |=> cnt_busy >= $past(cnt_busy));
  a_cnt_run :
  assert property (!cnt_clear |=> cnt_run >= $past(cnt_run));
  a_cnt_issue :
  assert property (!cnt_clear |=> cnt_issue >= $past(cnt_issue));
  a_cnt_bank :
  assert property (!cnt_clear |=> cnt_bank >= $past(cnt_bank));
  a_cnt_empty :
  assert property (!cnt_clear |=> cnt_empty >= $past(cnt_empty));
  a_cnt_credit :
  assert property (!cnt_clear |=> cnt_credit >= $past(cnt_credit));
  a_gap_max :
  assert property (!cnt_clear |=> gap_max >= $past(gap_max));
  a_cnt_cleared :
  assert property (cnt_clear |=> cnt_busy == 0 && cnt_run == 0 && cnt_issue == 0 &&
      cnt_bank == 0 && cnt_empty == 0 && cnt_credit == 0 && gap_max == 0);
  a_busy_sat :
  assert property (cnt_busy == '1 && !cnt_clear |=> cnt_busy == '1);
  a_issue_sat :
  assert property (cnt_issue == '1 && !cnt_clear |=> cnt_issue == '1);
  a_gap_sat :
  assert property (gap_max == '1 && !cnt_clear |=> gap_max == '1);

  // List build registers: reserved bits stay zero, and the registers change
  // only in a write
  a_grid_size_fields :
  assert property ((grid_size & ~32'h007F7F7F) == 32'd0);
  a_grid_ctrl_fields :
  assert property ((grid_ctrl & ~32'h00000703) == 32'd0);
  a_home_fields :
  assert property (((home_lo | home_hi) & ~32'h003F3F3F) == 32'd0);
  a_list_regs_written :
  assert property ($changed(
      {grid_size, grid_ctrl, home_lo, home_hi, list_cutoff2}
  ) && $past(
      rst_n
  ) |-> $past(
      aw_full && w_full && !s_axil_bvalid
  ));

  // Coverage
  c_aw_before_w :
  cover property (s_axil_awvalid && s_axil_awready && !s_axil_wvalid);
  c_w_before_aw :
  cover property (s_axil_wvalid && s_axil_wready && !s_axil_awvalid);
  c_slverr_write :
  cover property (s_axil_bvalid && s_axil_bresp == 2'b10);
  c_slverr_read :
  cover property (s_axil_rvalid && s_axil_rresp == 2'b10);
  c_b_stall :
  cover property (s_axil_bvalid && !s_axil_bready);
  c_r_stall :
  cover property (s_axil_rvalid && !s_axil_rready);
  c_irq :
  cover property (irq);
  c_abort :
  cover property (abort_req);

endmodule
