// Bound checker of erx_mon: histogram pipeline, sweep and counter invariants.
`default_nettype none

module erx_mon_sva #(
    parameter int NSYM = 128
) (
    input wire         clk,
    input wire         rst_n,
    input wire         soft_rst,
    input wire         csr_cnt_clr,
    input wire         csr_hist_clear,
    input wire         csr_hist_read,
    input wire [  8:0] csr_hist_addr,
    input wire         mon_hist_ready,
    input wire [ 15:0] mon_hist_data,
    input wire         mon_hist_done,
    input wire         mon_prbs_sat,
    input wire [ 47:0] prbs_bit_count,
    input wire [ 47:0] prbs_err_count,
    input wire [223:0] event_counts,
    input wire         hist_take,
    input wire         hist_busy,
    input wire [  6:0] hist_sweep_addr,
    input wire         hist_valid_s1,
    input wire         hist_valid_s2,
    input wire [  8:0] hist_bin_s2,
    input wire         hist_read_issue,
    input wire         ram_wr_en,
    input wire [  6:0] ram_wr_addr,
    input wire [ 63:0] ram_wr_data
);

  localparam int EVENTS = 7;
  localparam int CNT_W = 32;
  localparam int HIST_W = 16;
  localparam int BLOCK_BITS = 2 * NSYM;
  localparam logic [47:0] PRBS_LAST = 48'hFFFF_FFFF_FFFF - 48'(BLOCK_BITS) + 48'd1;

  default clocking cb @(posedge clk);
  endclocking

  // Assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // HISTOGRAM SWEEP AND SAMPLING
  a_no_take_while_busy :
  assert property (hist_take |-> !hist_busy);

  a_no_sample_write_while_busy :
  assert property (hist_busy |-> !hist_valid_s2);

  a_sweep_ends :
  assert property (hist_busy && &hist_sweep_addr && !csr_hist_clear && !soft_rst |=> !hist_busy);

  a_clear_restarts_sweep :
  assert property (csr_hist_clear && !soft_rst |=> hist_busy && hist_sweep_addr == 7'd0);

  a_sweep_writes_zero :
  assert property (hist_busy |-> ram_wr_en && ram_wr_addr == hist_sweep_addr && ram_wr_data == '0);

  // The APB read takes the read port only when no write lands at its edge
  a_read_port_free :
  assert property (hist_read_issue |-> !ram_wr_en && !hist_valid_s1);

  a_ready_pulse :
  assert property (mon_hist_ready |=> !mon_hist_ready);

  a_ready_requested :
  assert property (mon_hist_ready |-> $past(csr_hist_read, 2));

  a_done_pulse :
  assert property (mon_hist_done |=> !mon_hist_done);

  // SHADOW COUNTS OF TWO BINS
  // The first sample written after a sweep picks a word, and two bins of it
  // are counted here. Every later write of that word must carry both counts.
  logic watch_valid;
  logic [8:0] watch_bin;
  logic [8:0] watch_base;
  logic [8:0] shadow_bin[2];
  logic [HIST_W-1:0] shadow_count[2];
  logic [HIST_W-1:0] shadow_next[2];
  logic watch_pick;
  logic watch_write;
  logic [8:0] read_bin;

  assign watch_pick  = !watch_valid && hist_valid_s2;
  assign watch_base  = watch_pick ? hist_bin_s2 : watch_bin;
  assign watch_write = hist_valid_s2 && hist_bin_s2[8:2] == watch_base[8:2];

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      shadow_bin[index]  = watch_base ^ 9'(index);
      shadow_next[index] = watch_pick ? '0 : shadow_count[index];
      if (hist_valid_s2 && hist_bin_s2 == shadow_bin[index] && shadow_next[index] != '1) begin
        shadow_next[index] = shadow_next[index] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_valid  <= 1'b0;
      watch_bin    <= '0;
      shadow_count <= '{default: '0};
    end else if (soft_rst || hist_busy || csr_hist_clear) begin
      watch_valid <= 1'b0;
    end else if (watch_write) begin
      watch_valid  <= 1'b1;
      watch_bin    <= watch_base;
      shadow_count <= shadow_next;
    end
  end

  a_no_lost_increment :
  assert property (watch_write && !hist_busy |->
      ram_wr_data[HIST_W*shadow_bin[0][1:0]+:HIST_W] == shadow_next[0] &&
      ram_wr_data[HIST_W*shadow_bin[1][1:0]+:HIST_W] == shadow_next[1]);

  always_ff @(posedge clk) begin
    if (hist_read_issue) begin
      read_bin <= csr_hist_addr;
    end
  end

  a_read_matches_shadow :
  assert property (mon_hist_ready && watch_valid && read_bin[8:1] == watch_bin[8:1] |->
      mon_hist_data == shadow_count[read_bin[0]^watch_bin[0]]);

  // EVENT COUNTERS
  for (genvar index = 0; index < EVENTS; index++) begin : g_event
    a_event_no_wrap :
    assert property (!csr_cnt_clr && !soft_rst |=> event_counts[index*CNT_W+:CNT_W] >= $past(
        event_counts[index*CNT_W+:CNT_W]
    ));
  end

  // PRBS COUNTS
  a_prbs_bits_no_wrap :
  assert property (!csr_cnt_clr && !soft_rst |=> prbs_bit_count >= $past(prbs_bit_count));

  a_prbs_errs_no_wrap :
  assert property (!csr_cnt_clr && !soft_rst |=> prbs_err_count >= $past(prbs_err_count));

  a_prbs_errs_below_bits :
  assert property (prbs_err_count <= prbs_bit_count);

  a_prbs_stop_together :
  assert property (mon_prbs_sat && !csr_cnt_clr && !soft_rst |=> $stable(
      prbs_bit_count
  ) && $stable(
      prbs_err_count
  ));

  a_prbs_errs_with_bits :
  assert property (!csr_cnt_clr && !soft_rst ##1 $changed(
      prbs_err_count
  ) |-> $changed(
      prbs_bit_count
  ));

  a_prbs_sat_at_last_block :
  assert property (mon_prbs_sat |-> prbs_bit_count == PRBS_LAST);

endmodule

`default_nettype wire
