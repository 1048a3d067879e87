// Checker for the clock-recovery loop invariants.
module erx_cdr_sva (
    clk,
    rst_n,
    soft_rst,
    seq_cdr_run,
    seq_cdr_integrate,
    seq_int_load,
    seq_slew,
    pi_code,
    cdr_phase,
    cdr_int,
    cdr_z_valid,
    cdr_step,
    cdr_clamp_event,
    cdr_bound_event
);

  // shared include, most of its names are used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic soft_rst;
  input logic seq_cdr_run;
  input logic seq_cdr_integrate;
  input logic seq_int_load;
  input logic [ERX_SLEW_W-1:0] seq_slew;
  input logic [ERX_CODE_W-1:0] pi_code;
  input logic [ERX_PHI_W-1:0] cdr_phase;
  input logic [ERX_INT_W-1:0] cdr_int;
  input logic cdr_z_valid;
  input logic [ERX_Z_W-1:0] cdr_step;
  input logic cdr_clamp_event;
  input logic cdr_bound_event;

  localparam int CODES = 1 << ERX_CODE_W;
  localparam int STEP_CODES = ERX_STEP_MAX >> ERX_PHI_FRAC;
  localparam logic [ERX_PHI_W-1:0] PHASE_UP = ERX_PHI_W'(ERX_STEP_MAX);
  localparam logic [ERX_PHI_W-1:0] PHASE_DOWN = ERX_PHI_W'(-ERX_STEP_MAX);

  function automatic bit code_step_ok(logic [ERX_CODE_W-1:0] now, logic [ERX_CODE_W-1:0] previous);
    logic [ERX_CODE_W-1:0] delta;
    delta = now - previous;
    return (int'(delta) <= STEP_CODES) || (int'(delta) >= CODES - STEP_CODES);
  endfunction

  function automatic bit phase_step_ok(logic [ERX_PHI_W-1:0] now, logic [ERX_PHI_W-1:0] previous);
    logic [ERX_PHI_W-1:0] delta;
    delta = now - previous;
    return (delta <= PHASE_UP) || (delta >= PHASE_DOWN);
  endfunction

  // PHASE CODE STEP
  // Only rst_n may move the code further, so the check is disabled under it alone.
  code_step_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) code_step_ok(pi_code, $past(pi_code)))
  else $error("pi_code moved from %0d to %0d", $past(pi_code), pi_code);

  phase_step_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) phase_step_ok(cdr_phase, $past(cdr_phase)))
  else $error("phase moved from 0x%05h to 0x%05h", $past(cdr_phase), cdr_phase);

  soft_reset_keeps_code :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst |=> $stable(pi_code))
  else $error("pi_code moved under the soft reset");

  // FROZEN LOOP
  frozen_integral_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!seq_cdr_run || !seq_cdr_integrate) && !seq_int_load && !soft_rst |=> $stable(
      cdr_int
  ))
  else $error("integral moved while frozen");

  // An open loop moves by the held frequency and the slew, clamped to 8 codes.
  function automatic logic [ERX_PHI_W-1:0] open_step(logic [ERX_INT_W-1:0] integral,
                                                     logic [ERX_SLEW_W-1:0] slew);
    logic signed [ERX_INC_W-1:0] raw;
    raw = ERX_INC_W'($signed(integral) >>> ERX_INT_SHIFT) + (ERX_INC_W'(slew) << ERX_PHI_FRAC);
    if (raw > ERX_INC_W'(ERX_STEP_MAX)) raw = ERX_INC_W'(ERX_STEP_MAX);
    if (raw < -ERX_INC_W'(ERX_STEP_MAX)) raw = -ERX_INC_W'(ERX_STEP_MAX);
    return ERX_PHI_W'(raw);
  endfunction

  open_phase_keeps_frequency :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_cdr_run && !soft_rst |=> cdr_phase == $past(cdr_phase) + open_step($past(cdr_int), $past(seq_slew)))
  else $error("open loop moved the phase from 0x%05h to 0x%05h", $past(cdr_phase), cdr_phase);

  closed_path_has_no_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cdr_z_valid || !seq_cdr_run |=> cdr_step == '0)
  else $error("proportional step on a closed path");

  // INTEGRAL BOUND AND ANTI-WINDUP
  integral_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (int'($signed(
      cdr_int
  )) <= ERX_INT_MAX) && (int'($signed(
      cdr_int
  )) >= -ERX_INT_MAX))
  else $error("integral %0d outside its bound", $signed(cdr_int));

  no_windup_up :
  assert property (@(posedge clk) disable iff (!rst_n) cdr_clamp_event && (cdr_phase - $past(
      cdr_phase
  ) == PHASE_UP) && !$past(
      seq_int_load
  ) |-> $signed(
      cdr_int
  ) <= $signed(
      $past(cdr_int)
  ))
  else $error("integral rose while the step was clamped high");

  no_windup_down :
  assert property (@(posedge clk) disable iff (!rst_n) cdr_clamp_event && (cdr_phase - $past(
      cdr_phase
  ) == PHASE_DOWN) && !$past(
      seq_int_load
  ) |-> $signed(
      cdr_int
  ) >= $signed(
      $past(cdr_int)
  ))
  else $error("integral fell while the step was clamped low");

  bound_event_needs_update :
  assert property (@(posedge clk) disable iff (!rst_n) cdr_bound_event |-> !$past(
      seq_int_load
  ) && $past(
      seq_cdr_run
  ) && $past(
      seq_cdr_integrate
  ))
  else $error("bound event without an integral update");

  // COVERAGE
  clamp_seen :
  cover property (@(posedge clk) disable iff (!rst_n) cdr_clamp_event);

  bound_seen :
  cover property (@(posedge clk) disable iff (!rst_n) cdr_bound_event);

  code_wrap_up_seen :
  cover property (@(posedge clk) disable iff (!rst_n) int'($past(
      pi_code
  )) > int'(pi_code) + STEP_CODES);

endmodule
