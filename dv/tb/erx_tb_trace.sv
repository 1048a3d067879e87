// TRACE FORMAT
// One text file per stream in the trace folder, one record a line, fields
// separated by single spaces. Every field is hex without a prefix, padded to
// the width of its wire, and a signed wire is written as its two's
// complement bit pattern at its own width. Multi-symbol wires keep their port
// packing (slice i of adc_data in bits [7i+6:7i] and so on).
//
// Cycle c is the period after rising edge c, and edge 0 is the first rising
// edge of the run. A record of cycle c holds the inputs that edge c sampled
// and the outputs and trace wires that edge c registered. cycle is 8 digits.
//
//   adc.trc   cycle rst_n adc_valid adc_data
//   out.trc   cycle pi_code vga_code rx_valid rx_data rx_lock irq
//   apb.trc   cycle setup_cycle pwrite paddr pwdata pstrb pprot prdata pslverr
//   y.trc     cycle trc_y_valid trc_y
//   slc.trc   cycle trc_slc_valid trc_slc_d trc_slc_u
//   pd.trc    cycle trc_pd_valid trc_pd_z trc_pd_trans
//   loop.trc  cycle trc_cdr_phase trc_cdr_int trc_agc trc_seq_state trc_bank_epoch
//   acq.trc   cycle trc_acq_step trc_ctr_phase trc_ctr_pick trc_ctr_ref
//   mlse.trc  cycle trc_mlse_valid trc_mlse_d
//   bank.trc  cycle trc_bank
//   chan.trc  cycle code vga phase instant
//   sym.trc   first levels
//   meta.trc  key value
//   deposit.trc cycle kind index value
//
// apb.trc has one record per transfer: cycle is the edge that completed the
// access phase and setup_cycle the edge that sampled the setup phase.
// chan.trc describes the ADC word of block c: the phase and VGA codes it was
// sampled with, the unwrapped phase code (16 digits) and the sampling instant
// of slice 0 in units of 2^-32 UI (16 digits). sym.trc holds NSYM transmitted
// symbols a line, first the index of the first symbol (16 digits), then the
// level indices (0..3 for -3, -1, +1, +3) two bits each, first symbol in the
// LSBs. The sample at instant s sees symbol k through the pulse response at
// s - k UI. meta.trc has plain decimal or text values. deposit.trc lists the
// monitor counters that the testbench forced in cycle c, after edge c: kind 0
// is event counter index, 1 the PRBS bit count, 2 the PRBS error count and 3
// histogram bin index.
module erx_tb_trace #(
    parameter int NSYM = 128
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  adc_valid,
    input logic [  7*NSYM-1:0]   adc_data,
    input logic [         6:0]   pi_code,
    input logic [         5:0]   vga_code,
    input logic                  rx_valid,
    input logic [  2*NSYM-1:0]   rx_data,
    input logic                  rx_lock,
    input logic                  irq,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [        11:0]   paddr,
    input logic [        31:0]   pwdata,
    input logic [         3:0]   pstrb,
    input logic [         2:0]   pprot,
    input logic [        31:0]   prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  y_valid,
    input logic [  9*NSYM-1:0]   y,
    input logic                  slc_valid,
    input logic [  2*NSYM-1:0]   slc_d,
    input logic [ 10*NSYM-1:0]   slc_u,
    input logic                  pd_valid,
    input logic [        26:0]   pd_z,
    input logic [         7:0]   pd_trans,
    input logic [        16:0]   cdr_phase,
    input logic [        21:0]   cdr_int,
    input logic [        15:0]   agc,
    input logic                  mlse_valid,
    input logic [  2*NSYM-1:0]   mlse_d,
    input logic [      24*16-1:0] bank,
    input logic                  bank_epoch,
    input logic [         2:0]   seq_state,
    input logic [         1:0]   acq_step,
    input logic [         6:0]   ctr_phase,
    input logic [         6:0]   ctr_pick,
    input logic [        14:0]   ctr_ref
);

  int adc_fd;
  int out_fd;
  int apb_fd;
  int y_fd;
  int slc_fd;
  int pd_fd;
  int loop_fd;
  int acq_fd;
  int mlse_fd;
  int bank_fd;
  int chan_fd;
  int sym_fd;
  int meta_fd;
  int deposit_fd;
  longint edge_index = -1;
  longint setup_edge = -1;

  function automatic int open_stream(string folder, string name);
    int fd;
    fd = $fopen({folder, "/", name}, "w");
    if (fd == 0) $fatal(1, "cannot write trace file %s/%s", folder, name);
    return fd;
  endfunction

  function automatic void open(string folder, bit datapath);
    adc_fd = open_stream(folder, "adc.trc");
    out_fd = open_stream(folder, "out.trc");
    apb_fd = open_stream(folder, "apb.trc");
    loop_fd = open_stream(folder, "loop.trc");
    acq_fd = open_stream(folder, "acq.trc");
    bank_fd = open_stream(folder, "bank.trc");
    chan_fd = open_stream(folder, "chan.trc");
    sym_fd = open_stream(folder, "sym.trc");
    meta_fd = open_stream(folder, "meta.trc");
    deposit_fd = open_stream(folder, "deposit.trc");
    y_fd = 0;
    slc_fd = 0;
    pd_fd = 0;
    mlse_fd = 0;
    if (datapath) begin
      y_fd = open_stream(folder, "y.trc");
      slc_fd = open_stream(folder, "slc.trc");
      pd_fd = open_stream(folder, "pd.trc");
      mlse_fd = open_stream(folder, "mlse.trc");
    end
  endfunction

  function automatic void meta(string key, string value);
    if (meta_fd != 0) $fwrite(meta_fd, "%s %s\n", key, value);
  endfunction

  function automatic void deposit(longint cycle, int kind, int index, longint value);
    if (deposit_fd != 0) $fwrite(deposit_fd, "%h %h %h %h\n", 32'(cycle), 4'(kind), 16'(index), 48'(value));
  endfunction

  // Called on the falling edge before the testbench changes any input.
  function automatic void write_cycle(longint cycle);
    bit [31:0] c;
    if (adc_fd == 0) return;
    c = 32'(cycle);
    $fwrite(adc_fd, "%h %h %h %h\n", c, rst_n, adc_valid, adc_data);
    $fwrite(out_fd, "%h %h %h %h %h %h %h\n", c, pi_code, vga_code, rx_valid, rx_data, rx_lock, irq);
    $fwrite(loop_fd, "%h %h %h %h %h %h\n", c, cdr_phase, cdr_int, agc, seq_state, bank_epoch);
    $fwrite(acq_fd, "%h %h %h %h %h\n", c, acq_step, ctr_phase, ctr_pick, ctr_ref);
    $fwrite(bank_fd, "%h %h\n", c, bank);
    if (y_fd != 0) begin
      $fwrite(y_fd, "%h %h %h\n", c, y_valid, y);
      $fwrite(slc_fd, "%h %h %h %h\n", c, slc_valid, slc_d, slc_u);
      $fwrite(pd_fd, "%h %h %h %h\n", c, pd_valid, pd_z, pd_trans);
      $fwrite(mlse_fd, "%h %h %h\n", c, mlse_valid, mlse_d);
    end
  endfunction

  // channel side of the block captured at the next edge
  function automatic void write_channel(longint block, int code, int vga, longint phase, real instant);
    longint fixed;
    if (chan_fd == 0) return;
    fixed = longint'(instant * 4294967296.0);
    $fwrite(chan_fd, "%h %h %h %h %h\n", 32'(block), 7'(code), 6'(vga), phase, fixed);
  endfunction

  function automatic void close();
    if (adc_fd == 0) return;
    $fclose(adc_fd);
    $fclose(out_fd);
    $fclose(apb_fd);
    $fclose(loop_fd);
    $fclose(acq_fd);
    $fclose(bank_fd);
    $fclose(chan_fd);
    $fclose(sym_fd);
    $fclose(meta_fd);
    $fclose(deposit_fd);
    if (y_fd != 0) begin
      $fclose(y_fd);
      $fclose(slc_fd);
      $fclose(pd_fd);
      $fclose(mlse_fd);
    end
    adc_fd = 0;
  endfunction

  // APB MONITOR
  always @(posedge clk) begin
    edge_index = edge_index + 1;
    if (psel && !penable) setup_edge = edge_index;
    if (psel && penable && pready && apb_fd != 0)
      $fwrite(apb_fd, "%h %h %h %h %h %h %h %h %h\n", 32'(edge_index), 32'(setup_edge), pwrite, paddr, pwdata, pstrb,
              pprot, prdata, pslverr);
  end

endmodule
