// Cover points of the verification plan, bound to the lane top.

module erx_lane_cover #(
    parameter int NSYM = 128
) (
    input logic              clk,
    input logic              rst_n,
    input logic              soft_rst,
    // sequencer
    input logic [       2:0] seq_state,
    input logic              seq_lock,
    input logic              seq_restart,
    input logic              seq_timeout,
    input logic              seq_lol,
    input logic              csr_restart,
    input logic              acq_burst_end,
    input logic              acq_burst_up,
    input logic              acq_burst_down,
    input logic              acq_confirm_failed,
    input logic              acq_start,
    input logic              acq_repeat,
    input logic              acq_margin_failed,
    input logic              acq_centre_start,
    input logic              acq_centre_done,
    input logic              win_end,
    input logic              win_pass,
    input logic              win_fail,
    input logic              win_burst,
    input logic signed [49:0] win_net,
    input logic [       2:0] seq_main_cursor,
    input logic [       1:0] seq_decimation,
    input logic              seq_hold,
    input logic              seq_int_load,
    // datapath
    input logic              ffe_y_valid,
    input logic [9*NSYM-1:0] ffe_y,
    input logic [  NSYM-1:0] ffe_sat_s4,
    input logic [       7:0] mlse_bm_sat_count,
    input logic              mlse_valid,
    input logic              adp_err_valid,
    input logic [       4:0] adp_clip_count,
    input logic              adp_agc_event,
    input logic              adp_vote_on,
    // clock recovery
    input logic [       6:0] pi_code,
    input logic              cdr_clamp_high,
    input logic              cdr_clamp_low,
    input logic              cdr_bound_event,
    // banks
    input logic              csr_load,
    input logic              seq_load,
    input logic              csr_capture,
    // register file
    input logic              apb_setup,
    input logic              apb_pwrite,
    input logic              dec_hit,
    input logic              dec_read_only,
    input logic              dec_datapath,
    input logic              dec_hist,
    input logic              csr_hist_run,
    input logic [       8:0] irq_set,
    input logic [       8:0] irq_clear,
    input logic              csr_hist_read,
    input logic              mon_hist_busy,
    // monitor
    input logic              mon_prbs_sync,
    input logic              prbs_check,
    input logic              prbs_active,
    input logic              prbs_over,
    input logic              mon_prbs_zero_seed,
    input logic              mon_cnt_sat,
    input logic              mon_prbs_sat
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, only the state codes and the net bound are used here
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // HISTORY
  logic [     2:0] state_prev_q;
  logic [     6:0] code_prev_q;
  logic            code_seen_q;
  logic [     5:0] load_age_q;
  logic            soft_rst_q;
  logic            cnt_sat_q;
  logic            prbs_sat_q;
  logic            prbs_sync_q;
  logic [NSYM-1:0] ffe_sat_s5_q;
  logic            load_now;

  assign load_now = csr_load | seq_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_prev_q <= ERX_ST_IDLE;
      code_seen_q  <= 1'b0;
      load_age_q   <= '0;
      soft_rst_q   <= 1'b0;
      cnt_sat_q    <= 1'b0;
      prbs_sat_q   <= 1'b0;
      prbs_sync_q  <= 1'b0;
    end else begin
      state_prev_q <= soft_rst ? ERX_ST_IDLE : seq_state;
      code_seen_q  <= 1'b1;
      soft_rst_q   <= soft_rst;
      cnt_sat_q    <= mon_cnt_sat;
      prbs_sat_q   <= mon_prbs_sat;
      prbs_sync_q  <= mon_prbs_sync & ~soft_rst;
      // edges since the last LOAD request, 0 when there was none
      if (load_now) load_age_q <= 6'd1;
      else if ((load_age_q != 0) && (load_age_q != '1)) load_age_q <= load_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    code_prev_q  <= pi_code;
    ffe_sat_s5_q <= ffe_sat_s4;
  end

  // FFE SATURATION BY DIRECTION
  logic ffe_sat_high;
  logic ffe_sat_low;

  always_comb begin
    ffe_sat_high = 1'b0;
    ffe_sat_low  = 1'b0;
    for (int i = 0; i < NSYM; i++) begin
      if (ffe_sat_s5_q[i] && ffe_y[9*i+8]) ffe_sat_low = 1'b1;
      if (ffe_sat_s5_q[i] && !ffe_y[9*i+8]) ffe_sat_high = 1'b1;
    end
    ffe_sat_high &= ffe_y_valid;
    ffe_sat_low &= ffe_y_valid;
  end

  // SEQUENCER STATES
  c_state_idle :
  cover property (@(posedge clk) disable iff (!rst_n) seq_state == ERX_ST_IDLE);
  c_state_signal_detect :
  cover property (@(posedge clk) disable iff (!rst_n) seq_state == ERX_ST_SIGNAL);
  c_state_agc :
  cover property (@(posedge clk) disable iff (!rst_n) seq_state == ERX_ST_AGC);
  c_state_cdr_coarse :
  cover property (@(posedge clk) disable iff (!rst_n) seq_state == ERX_ST_CDR_COARSE);
  c_state_ffe_slicer :
  cover property (@(posedge clk) disable iff (!rst_n) seq_state == ERX_ST_FFE_SLICER);
  c_state_mlse :
  cover property (@(posedge clk) disable iff (!rst_n) seq_state == ERX_ST_MLSE);
  c_state_track :
  cover property (@(posedge clk) disable iff (!rst_n) seq_state == ERX_ST_TRACK);
  c_state_los_hold :
  cover property (@(posedge clk) disable iff (!rst_n) seq_state == ERX_ST_LOS_HOLD);

  // SEQUENCER TRANSITIONS
  c_idle_to_signal_detect :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_IDLE && seq_state == ERX_ST_SIGNAL);
  c_signal_detect_to_agc :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_SIGNAL && seq_state == ERX_ST_AGC);
  c_agc_to_cdr_coarse :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_AGC && seq_state == ERX_ST_CDR_COARSE);
  c_cdr_coarse_to_ffe_slicer :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_CDR_COARSE && seq_state == ERX_ST_FFE_SLICER);
  c_ffe_slicer_to_mlse :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_FFE_SLICER && seq_state == ERX_ST_MLSE);
  c_mlse_to_track :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_MLSE && seq_state == ERX_ST_TRACK);
  c_disable_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q != ERX_ST_IDLE && seq_state == ERX_ST_IDLE);

  // loss of signal from every watched state, and both ways out of LOS_HOLD
  c_los_from_agc :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_AGC && seq_state == ERX_ST_LOS_HOLD);
  c_los_from_cdr_coarse :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_CDR_COARSE && seq_state == ERX_ST_LOS_HOLD);
  c_los_from_ffe_slicer :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_FFE_SLICER && seq_state == ERX_ST_LOS_HOLD);
  c_los_from_mlse :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_MLSE && seq_state == ERX_ST_LOS_HOLD);
  c_los_from_track :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_TRACK && seq_state == ERX_ST_LOS_HOLD);
  c_los_hold_to_agc :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      state_prev_q == ERX_ST_LOS_HOLD && seq_state == ERX_ST_AGC);
  c_los_hold_timeout :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      seq_restart && seq_timeout && seq_state == ERX_ST_LOS_HOLD);

  // restarts, sampled on the strobes of the cycle before the edge
  c_timeout_restart :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      seq_restart && seq_timeout && seq_state != ERX_ST_LOS_HOLD);
  c_command_restart :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      seq_restart && csr_restart && !seq_timeout);
  c_loss_of_lock :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) seq_lol);

  // FREQUENCY ACQUISITION
  // bursts counted by a measurement, a measurement repeated at once, and a failed confirm
  // that measures again
  c_burst_up :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) acq_burst_end && acq_burst_up);
  c_burst_down :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) acq_burst_end && acq_burst_down);
  c_confirm_remeasure :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) acq_confirm_failed ##1 acq_start);
  c_measure_repeat :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) acq_repeat ##1 acq_start);
  c_confirm_margin :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) acq_margin_failed);
  c_confirm_recentre :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) acq_margin_failed ##1 acq_centre_start);
  c_centre_done :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) acq_centre_done);

  // lock windows failed by a slip or by the runaway bound
  c_window_burst :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) win_end && win_burst);
  c_window_runaway :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      win_end && ((win_net > 50'(ERX_NET_MAX)) || (win_net < -50'(ERX_NET_MAX))));

  // lock window refused for lack of data
  c_window_refused :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) win_end && !win_pass && !win_fail);

  // MLSE window of 2^(LOCK_WIN + 8) cycles at decimation 64 that passes and locks
  c_mlse_lock_decimation_64 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      win_end && win_pass && seq_state == ERX_ST_MLSE && seq_decimation == 2'd3 ##1 seq_lock);

  // STATIC CONFIGURATION IN USE
  c_main_cursor_2 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      ffe_y_valid && seq_main_cursor == 3'd2);
  c_main_cursor_3 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      ffe_y_valid && seq_main_cursor == 3'd3);
  c_main_cursor_4 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      ffe_y_valid && seq_main_cursor == 3'd4);
  // At NSYM = 4 a position of 5 acts as 4, so it cannot be used there.
  if (NSYM > 4) begin : g_cursor_5
    c_main_cursor_5 :
    cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
        ffe_y_valid && seq_main_cursor == 3'd5);
  end

  c_decimation_8 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      adp_err_valid && !seq_hold && seq_decimation == 2'd0);
  c_decimation_16 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      adp_err_valid && !seq_hold && seq_decimation == 2'd1);
  c_decimation_32 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      adp_err_valid && !seq_hold && seq_decimation == 2'd2);
  c_decimation_64 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      adp_err_valid && !seq_hold && seq_decimation == 2'd3);

  // CLOCK RECOVERY LIMITS
  c_step_clamp_high :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) cdr_clamp_high);
  c_step_clamp_low :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) cdr_clamp_low);
  c_integral_bound :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) cdr_bound_event);
  c_integral_load :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) seq_int_load);
  // The code never moves more than 8, so a jump across the ends of the range is a wrap.
  c_code_wrap_up :
  cover property (@(posedge clk) disable iff (!rst_n || !code_seen_q)
      code_prev_q >= 7'd120 && pi_code <= 7'd7);
  c_code_wrap_down :
  cover property (@(posedge clk) disable iff (!rst_n || !code_seen_q)
      code_prev_q <= 7'd7 && pi_code >= 7'd120);

  // SATURATION AND CLIPPING
  c_ffe_sat_high :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) ffe_sat_high);
  c_ffe_sat_low :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) ffe_sat_low);
  c_branch_metric_sat :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) mlse_bm_sat_count != 0);
  c_coefficient_clip :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) adp_clip_count != 0);
  c_agc_limit :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) adp_agc_event);

  // TRACKING VOTES
  c_vote_delay_done :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) adp_vote_on);

  // BANK COMMANDS
  c_load_with_capture :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) load_now && csr_capture);
  c_load_within_discard :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      load_now && load_age_q != 0 && load_age_q <= 6'd27);
  c_software_and_automatic_load :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) csr_load && seq_load);

  // APB ERRORS
  c_apb_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) apb_setup && !dec_hit);
  c_apb_read_only_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_setup && dec_hit && apb_pwrite && dec_read_only);
  c_apb_datapath_in_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_setup && dec_hit && dec_datapath && soft_rst);
  c_apb_histogram_while_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_setup && dec_hist && !apb_pwrite && csr_hist_run);

  // INTERRUPTS AND HISTOGRAM
  c_event_with_w1c :
  cover property (@(posedge clk) disable iff (!rst_n) (irq_set & irq_clear) != 0);
  c_histogram_read_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) csr_hist_read && mon_hist_busy);

  // PRBS CHECKER
  c_prbs_hunt_to_sync :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) !prbs_sync_q && mon_prbs_sync);
  c_prbs_sync_lost :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      prbs_check && prbs_active && prbs_over);
  c_prbs_zero_seed :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) mon_prbs_zero_seed);

  // COUNTER SATURATION
  c_event_counter_sat :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) !cnt_sat_q && mon_cnt_sat);
  c_prbs_counter_sat :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) !prbs_sat_q && mon_prbs_sat);

  // SOFT RESET UNDER TRAFFIC
  c_soft_reset_with_valid_bits :
  cover property (@(posedge clk) disable iff (!rst_n) soft_rst && !soft_rst_q && mlse_valid);

endmodule
