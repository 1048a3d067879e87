// READ TIMING
// A read completed at edge e returns the values of cycle e - 2. The model
// compares every read. The testbench checks the loop registers against the
// trace wires of that cycle, and the read behind a command against the rule
// that it still sees the state from before the command.

function automatic bit [31:0] traced_value(bit [11:0] address, longint at);
  bit [24*16-1:0] bank;
  int k;
  bank = bank_ring[at%RING];
  k = (address - ERX_REG_ACTIVE0) >> 2;
  case (address)
    ERX_REG_CDR_PHASE: return 32'(phase_ring[at%RING]);
    ERX_REG_CDR_INT: return 32'(signed'(integral_ring[at%RING]));
    ERX_REG_AGC_STATUS: return 32'(agc_ring[at%RING]) | 32'(agc_ring[at%RING] >> 10) << 16;
    default: return k == ERX_K_ALPHA ? 32'(bank[16*k+:16]) : 32'(signed'(bank[16*k+:16]));
  endcase
endfunction

function automatic bit traced_register(bit [11:0] address);
  return address == ERX_REG_CDR_PHASE || address == ERX_REG_CDR_INT || address == ERX_REG_AGC_STATUS ||
      (address >= ERX_REG_ACTIVE0 && address < ERX_REG_ACTIVE0 + 96);
endfunction

// read and the edge that completed it
task automatic timed_read(bit [11:0] address, output bit [31:0] data, output bit slverr, output longint completed);
  erx_tb_apb_request request;
  request = apb.post(0, address, 32'h0, 4'h0, 3'(random.below(8)));
  apb.wait_done(request);
  @(negedge clk);
  completed = cycle;
  data = request.rdata;
  slverr = request.slverr;
endtask

// A command followed back to back by two reads of one register
task automatic command_then_reads(int bit_index, bit [11:0] address, output bit [31:0] earlier,
                                  output bit [31:0] later);
  erx_tb_apb_request request;
  erx_tb_apb_request first;
  erx_tb_apb_request second;
  apb.idle_cycles = 0;
  request = apb.post(1, ERX_REG_CMD, 32'h1 << bit_index);
  first = apb.post(0, address);
  second = apb.post(0, address);
  apb.wait_done(second);
  check(!request.slverr && !first.slverr && !second.slverr, $sformatf("command %0d, reads of %h: PSLVERR", bit_index,
                                                                    address));
  earlier = first.rdata;
  later = second.rdata;
endtask

task automatic test_read_timing();
  bit [31:0] data;
  bit [31:0] earlier;
  bit [31:0] later;
  bit [31:0] held;
  bit slverr;
  bit [11:0] address;
  longint completed;
  int values[24];
  setup_fixed(0);
  wait_cycles(600);

  // adapt every group, so the bank and counts move under the reads
  quiet_begin();
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_CDR_INTEGRATE | 32'h1 << ERX_MAN_MLSE_DEC |
            32'h1 << ERX_MAN_TAP_EN | 32'h1 << ERX_MAN_ALPHA_EN | 32'h1 << ERX_MAN_LEVEL_EN |
            32'h1 << ERX_MAN_THR_EN | 32'h1 << ERX_MAN_AGC_RUN);
  quiet_end();
  wait_cycles(400);

  // every readable register, back to back and with gaps, twice
  for (int round = 0; round < 2; round++) begin
    for (int word = 0; word < 1024; word++) begin
      address = 12'(4 * word);
      if (!(rw_register(address) || ro_register(address) || address == ERX_REG_IRQ_RAW)) continue;
      apb.idle_cycles = round == 0 ? 0 : random.below(3);
      timed_read(address, data, slverr, completed);
      check(!slverr, $sformatf("read %h: PSLVERR", address));
      if (traced_register(address))
        check(data == traced_value(address, completed - 2), $sformatf(
              "read %h completed at edge %0d: %h, the trace holds %h in cycle %0d and %h in cycle %0d", address,
              completed, data, traced_value(address, completed - 2), completed - 2,
              traced_value(address, completed - 1), completed - 1));
    end
  end

  // CNT_SNAP: the read behind it returns the old snapshot
  apb.idle_cycles = 0;
  command(ERX_CMD_CNT_SNAP);
  wait_cycles(20);
  read_reg(ERX_REG_PRBS_BITS_LO, held);
  command_then_reads(ERX_CMD_CNT_SNAP, ERX_REG_PRBS_BITS_LO, earlier, later);
  check(earlier == held, $sformatf("PRBS_BITS_LO right after CNT_SNAP %h, the old snapshot %h", earlier, held));
  check(later != held, "PRBS_BITS_LO unchanged two reads after CNT_SNAP");

  // CAPTURE
  read_reg(ERX_REG_SNAPSHOT0 + 4 * fixed_main_cursor, held);
  command_then_reads(ERX_CMD_CAPTURE, ERX_REG_SNAPSHOT0 + 12'(4 * fixed_main_cursor), earlier, later);
  check(earlier == held, $sformatf("SNAPSHOT right after CAPTURE %h, the old snapshot %h", earlier, held));

  // LOAD of a changed main tap, with the taps held so that only the LOAD moves it
  quiet_begin();
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_MLSE_DEC);
  quiet_end();
  values = fixed_coef;
  values[fixed_main_cursor] += 7;
  write_shadow(values);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
  read_reg(ERX_REG_ACTIVE0 + 4 * fixed_main_cursor, held);
  command_then_reads(ERX_CMD_LOAD, ERX_REG_ACTIVE0 + 12'(4 * fixed_main_cursor), earlier, later);
  check(earlier == held, $sformatf("ACTIVE right after LOAD %h, before it %h", earlier, held));
  check(later[15:0] == loaded_field(fixed_main_cursor, values[fixed_main_cursor]),
        $sformatf("ACTIVE two reads after LOAD %h, loaded %h", later,
                  loaded_field(fixed_main_cursor, values[fixed_main_cursor])));
  read_reg(ERX_REG_STATUS, held);
  command_then_reads(ERX_CMD_LOAD, ERX_REG_STATUS, earlier, later);
  check(earlier[ERX_STATUS_EPOCH] == held[ERX_STATUS_EPOCH] && later[ERX_STATUS_EPOCH] != held[ERX_STATUS_EPOCH],
        $sformatf("EPOCH %0d, %0d, %0d around a LOAD", held[ERX_STATUS_EPOCH], earlier[ERX_STATUS_EPOCH],
                  later[ERX_STATUS_EPOCH]));

  // HIST_CLEAR and PRBS_RESYNC, checked by the model
  command_then_reads(ERX_CMD_HIST_CLEAR, ERX_REG_STATUS, earlier, later);
  check(later[ERX_STATUS_HIST_BUSY], "HIST_BUSY clear two reads after HIST_CLEAR");
  command_then_reads(ERX_CMD_PRBS_RESYNC, ERX_REG_STATUS, earlier, later);
  command_then_reads(ERX_CMD_CNT_CLR, ERX_REG_STATUS, earlier, later);
  write_shadow(fixed_coef);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
  command(ERX_CMD_LOAD);
  wait_cycles(300);
endtask
