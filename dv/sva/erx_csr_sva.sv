// Bound checker of the APB register file.

module erx_csr_sva #(
    parameter int STATE_W = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               apb_psel,
    input logic               apb_penable,
    input logic               apb_pwrite,
    input logic [       11:0] apb_paddr,
    input logic [       31:0] apb_pwdata,
    input logic [        3:0] apb_pstrb,
    input logic [        2:0] apb_pprot,
    input logic [       31:0] apb_prdata,
    input logic               apb_pready,
    input logic               apb_pslverr,
    input logic [STATE_W-1:0] csr_state,      // every APB-written register
    input logic [        6:0] csr_commands,
    input logic [        8:0] irq_raw,
    input logic [        8:0] irq_enable,
    input logic               irq,
    input logic               csr_hist_run,
    input logic               mon_hist_done,
    input logic [        5:0] csr_ctrl,
    input logic               soft_rst,
    input logic [      239:0] csr_shadow,
    input logic [      239:0] csr_committed
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, only some constants are used here
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic apb_setup;
  logic apb_access;
  logic apb_error_done;

  assign apb_setup = apb_psel && !apb_penable;
  assign apb_access = apb_psel && apb_penable;
  assign apb_error_done = apb_access && apb_pready && apb_pslverr;

  // The reset is sampled by the assertions as well as resetting the register file.
  /* verilator lint_off SYNCASYNCNET */

  // Nothing is checked before the first reset, because the state is unknown until then.
  logic reset_seen_q;

  initial reset_seen_q = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen_q <= 1'b1;

  // PREADY IN RESET
  a_reset_not_ready :
  assert property (@(posedge clk) reset_seen_q && !rst_n |-> !apb_pready);

  // APB PROTOCOL
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) apb_setup |=> apb_access);

  a_access_follows_setup_or_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) apb_access |-> $past(
      apb_setup
  ) || $past(
      apb_access && !apb_pready
  ));

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) apb_access |-> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pprot
  ));

  a_write_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) apb_access && apb_pwrite |-> $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) apb_pready |-> apb_access);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) apb_pslverr |-> apb_pready);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) apb_pslverr |-> apb_prdata == '0);

  // NOTHING CHANGES ON PSLVERR
  a_error_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) apb_error_done |=> $stable(
      csr_state
  ) && (csr_commands == '0));

  a_error_no_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) apb_error_done |=> ($past(
      irq_raw
  ) & ~irq_raw) == '0);

  a_error_keeps_run :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) apb_error_done && !mon_hist_done |=> $stable(
      csr_hist_run
  ));

  // COMMANDS AND INTERRUPT
  a_command_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) (csr_commands != '0) |=> (csr_commands == '0));

  a_irq_is_status_or :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) irq == |(irq_raw & irq_enable));

  a_soft_reset_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) soft_rst == csr_ctrl[ERX_CTRL_SOFT_RESET]);

  // COMMITTED BANK
  a_committed_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      !csr_ctrl[ERX_CTRL_SHADOW_EDIT] |=> csr_committed == $past(
      csr_shadow
  ));

  a_committed_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) csr_ctrl[ERX_CTRL_SHADOW_EDIT] |=> $stable(
      csr_committed
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
