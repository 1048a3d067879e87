package erx_tb_pkg;

  localparam int POINTS_PER_UI = 128;
  localparam real SYMBOL_RATE = 53.125e9;
  localparam real PI = 3.14159265358979323846;
  localparam int HISTORY_BITS = 16;
  localparam int HISTORY = 1 << HISTORY_BITS;
  localparam int BURST_WINDOW = 4096;  // symbols, clean-lock rule

  typedef enum int {
    SOURCE_PRBS,
    SOURCE_RANDOM,
    SOURCE_LEVEL,
    SOURCE_SQUARE
  } source_t;

  // Level index 0..3 stands for -3, -1, +1, +3.
  function automatic int level_value(int index);
    return 2 * index - 3;
  endfunction

  function automatic bit [1:0] level_to_gray(int index);
    case (index)
      0: return 2'b00;
      1: return 2'b01;
      2: return 2'b11;
      default: return 2'b10;
    endcase
  endfunction

  function automatic int gray_to_level(bit [1:0] gray);
    case (gray)
      2'b00: return 0;
      2'b01: return 1;
      2'b11: return 2;
      default: return 3;
    endcase
  endfunction

  // RANDOM NUMBERS
  // xoshiro256** seeded through splitmix64, so every stream is reproducible
  // from its seed alone and independent of process order.
  class erx_tb_random;
    local longint unsigned state[4];
    local bit have_spare;
    local real spare;

    function new(longint unsigned seed);
      longint unsigned mixed;
      mixed = seed;
      for (int i = 0; i < 4; i++) begin
        mixed += 64'h9e37_79b9_7f4a_7c15;
        state[i] = splitmix(mixed);
      end
      have_spare = 0;
      spare = 0.0;
    endfunction

    static function longint unsigned splitmix(longint unsigned value);
      longint unsigned z;
      z = value;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    static function longint unsigned rotate(longint unsigned value, int amount);
      return (value << amount) | (value >> (64 - amount));
    endfunction

    function longint unsigned next();
      longint unsigned result;
      longint unsigned shifted;
      result = rotate(state[1] * 5, 7) * 9;
      shifted = state[1] << 17;
      state[2] ^= state[0];
      state[3] ^= state[1];
      state[1] ^= state[2];
      state[0] ^= state[3];
      state[2] ^= shifted;
      state[3] = rotate(state[3], 45);
      return result;
    endfunction

    // uniform in (0, 1]
    function real uniform();
      longint unsigned top;
      top = (next() >> 11) + 1;
      return real'(top) * (1.0 / 9007199254740992.0);
    endfunction

    function int below(int limit);
      return int'(next() % longint'(limit));
    endfunction

    function real gaussian();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle = 2.0 * PI * uniform();
      spare = radius * $sin(angle);
      have_spare = 1;
      return radius * $cos(angle);
    endfunction
  endclass

  // PRBS31
  // x^31 + x^28 + 1, b(n) = b(n-31) ^ b(n-28), not inverted
  class erx_tb_prbs31;
    local bit [30:0] state;

    function new(bit [30:0] seed);
      state = (seed == 0) ? 31'h7fff_ffff : seed;
    endfunction

    function bit next_bit();
      bit value;
      value = state[30] ^ state[27];
      state = {state[29:0], value};
      return value;
    endfunction
  endclass

  // CHANNEL
  class erx_tb_channel;
    real pulse[];
    int pulse_points;
    int span_ui;
    real noise_sigma;
    source_t source;
    int run_level;
    int square_half;  // symbols at +3, then as many at -3
    int flips_pending;  // PRBS symbols still to move to the adjacent level
    longint flips_done;
    longint next_symbol;  // first symbol not yet generated
    local byte history[HISTORY];  // level index per symbol
    local erx_tb_prbs31 prbs;
    local erx_tb_random symbol_random;
    local erx_tb_random noise_random;
    local int symbol_fd;
    local int symbol_width;
    local bit [1:0] symbol_line[$];
    local longint symbol_line_first;

    function new(longint unsigned seed);
      noise_sigma = 0.0;
      source = SOURCE_PRBS;
      run_level = 3;
      square_half = 8;
      flips_pending = 0;
      flips_done = 0;
      next_symbol = 0;
      prbs = new(31'(erx_tb_random::splitmix(seed ^ 64'h5052_4253)));
      symbol_random = new(seed ^ 64'h5359_4d42);
      noise_random = new(seed ^ 64'h4e4f_4953);
      symbol_fd = 0;
      symbol_width = 128;
      symbol_line_first = 0;
    endfunction

    function void load_pulse(string path);
      int fd;
      string line;
      real value;
      real values[$];
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open pulse response %s", path);
      while (!$feof(fd)) begin
        line = "";
        void'($fgets(line, fd));
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%f", value) == 1) values.push_back(value);
      end
      $fclose(fd);
      if (values.size() < 2 * POINTS_PER_UI) $fatal(1, "pulse response %s is too short", path);

      // trailing zero point keeps the interpolation inside the array
      pulse_points = values.size();
      pulse = new[pulse_points + 1];
      foreach (values[i]) pulse[i] = values[i];
      pulse[pulse_points] = 0.0;
      span_ui = (pulse_points + POINTS_PER_UI - 1) / POINTS_PER_UI;
    endfunction

    function void trace_symbols(int fd, int width);
      symbol_fd = fd;
      symbol_width = width;
      symbol_line_first = next_symbol;
    endfunction

    function void set_source(source_t new_source, int level = 3);
      source = new_source;
      run_level = level;
    endfunction

    function int draw_symbol();
      bit msb;
      bit lsb;
      case (source)
        SOURCE_PRBS: begin
          msb = prbs.next_bit();
          lsb = prbs.next_bit();

          // one bit error: the Gray LSB flipped, an adjacent level sent
          if (flips_pending > 0) begin
            flips_pending--;
            flips_done++;
            lsb = !lsb;
          end
          return gray_to_level({msb, lsb});
        end
        SOURCE_RANDOM: return symbol_random.below(4);
        SOURCE_SQUARE: return ((next_symbol / square_half) % 2 == 0) ? 3 : 0;
        default: return run_level;
      endcase
    endfunction

    function void generate_until(longint last);
      int index;
      while (next_symbol <= last) begin
        index = draw_symbol();
        history[next_symbol[HISTORY_BITS-1:0]] = byte'(index);
        if (symbol_fd != 0) write_symbol(index);
        next_symbol++;
      end
    endfunction

    // Symbols before 0 are silent, and symbols older than the history are
    // gone. Neither occurs in a run, because the sampling time never falls
    // behind the history window.
    function int symbol(longint k);
      if (k < 0 || k >= next_symbol || k < next_symbol - HISTORY) return -1;
      return history[k[HISTORY_BITS-1:0]];
    endfunction

    function real waveform(real s);
      real position;
      longint base;
      longint first;
      real fraction;
      real sum;
      longint offset;
      int index;
      position = s * POINTS_PER_UI;
      base = longint'($floor(position));
      fraction = position - real'(base);
      first = longint'($floor(s));
      generate_until(first);
      sum = 0.0;
      for (longint k = first; k > first - span_ui - 1; k--) begin
        offset = base - k * POINTS_PER_UI;
        if (k < 0) break;
        if (offset >= pulse_points) break;
        index = int'(offset);
        sum += real'(level_value(history[k[HISTORY_BITS-1:0]])) *
            (pulse[index] + fraction * (pulse[index+1] - pulse[index]));
      end
      return sum;
    endfunction

    function real noise();
      if (noise_sigma == 0.0) return 0.0;
      return noise_sigma * noise_random.gaussian();
    endfunction

    // Symbol trace line: first symbol index, then the level indices of
    // symbol_width symbols packed two bits each, first symbol in the LSBs.
    local function void write_symbol(int index);
      string digits;
      bit [3:0] nibble;
      symbol_line.push_back(2'(index));
      if (symbol_line.size() < symbol_width) return;
      digits = "";
      for (int i = symbol_width - 2; i >= 0; i -= 2) begin
        nibble = {symbol_line[i+1], symbol_line[i]};
        digits = {digits, $sformatf("%h", nibble)};
      end
      $fwrite(symbol_fd, "%h %s\n", symbol_line_first, digits);
      symbol_line.delete();
      symbol_line_first += symbol_width;
    endfunction
  endclass

  // PHASE INTERPOLATOR, VGA AND ADC
  // Trim kinds of the ADC's per-slice trim DACs
  localparam int TRIM_OFFSET = 0;
  localparam int TRIM_GAIN = 1;
  localparam int TRIM_SKEW = 2;
  localparam int TRIM_KINDS = 3;

  // The mismatch of slice i is offset[i] LSB, gain_error[i] (a fraction of
  // the VGA gain) and skew[i] UI. A trim code c takes c steps off it, with
  // offset steps in LSB and gain and skew steps in percent and percent of a
  // UI. Codes outside the DAC range are clamped and counted.
  class erx_tb_adc;
    int nsym;
    real ppm;
    real jitter_pp;  // sinusoidal jitter, UI peak to peak
    real jitter_frequency;  // Hz
    real jitter_phase;
    real start_offset;  // UI
    real gain_base;
    real amplitude;  // channel output scale, 0 for loss of signal
    real skew[];
    real offset[];
    real gain_error[];
    int trim[TRIM_KINDS][];
    real trim_step[TRIM_KINDS];
    int trim_min[TRIM_KINDS];
    int trim_max[TRIM_KINDS];
    int trim_writes;
    int trim_clamps;
    longint block;
    longint phase_unwrapped;
    int last_code;
    bit started;
    real first_instant;  // slice 0 of the last block
    erx_tb_channel channel;

    function new(erx_tb_channel channel, int nsym);
      this.channel = channel;
      this.nsym = nsym;
      ppm = 0.0;
      jitter_pp = 0.0;
      jitter_frequency = 1.0e6;
      jitter_phase = 0.0;
      start_offset = 0.0;
      gain_base = 8.0;
      amplitude = 1.0;
      skew = new[nsym];
      offset = new[nsym];
      gain_error = new[nsym];
      foreach (skew[i]) skew[i] = 0.0;
      foreach (offset[i]) offset[i] = 0.0;
      foreach (gain_error[i]) gain_error[i] = 0.0;
      for (int kind = 0; kind < TRIM_KINDS; kind++) begin
        trim[kind] = new[nsym];
        foreach (trim[kind][i]) trim[kind][i] = 0;
        trim_min[kind] = -32;
        trim_max[kind] = 31;
      end
      trim_step[TRIM_OFFSET] = 0.125;
      trim_step[TRIM_GAIN] = 0.2;
      trim_step[TRIM_SKEW] = 0.1;
      trim_writes = 0;
      trim_clamps = 0;
      block = 0;
      phase_unwrapped = 0;
      last_code = 0;
      started = 0;
      first_instant = 0.0;
    endfunction

    function void set_trim_dac(int kind, real step, int minimum, int maximum);
      trim_step[kind] = step;
      trim_min[kind] = minimum;
      trim_max[kind] = maximum;
    endfunction

    function void write_trim(int slice, int kind, int code);
      int applied;
      applied = code;
      if (applied < trim_min[kind]) applied = trim_min[kind];
      if (applied > trim_max[kind]) applied = trim_max[kind];
      if (applied != code) trim_clamps++;
      trim[kind][slice] = applied;
      trim_writes++;
    endfunction

    // mismatch left after the trim, in LSB, fraction and UI
    function real residual(int kind, int slice);
      case (kind)
        TRIM_OFFSET: return offset[slice] - trim_step[TRIM_OFFSET] * real'(trim[TRIM_OFFSET][slice]);
        TRIM_GAIN: return gain_error[slice] - 0.01 * trim_step[TRIM_GAIN] * real'(trim[TRIM_GAIN][slice]);
        default: return skew[slice] - 0.01 * trim_step[TRIM_SKEW] * real'(trim[TRIM_SKEW][slice]);
      endcase
    endfunction

    function real gain(int vga_code);
      return gain_base * (10.0 ** (real'(vga_code - 32) * 0.25 / 20.0));
    endfunction

    // unwrap: every code change is a signed step in -64..63
    function void follow_code(int code);
      int step;
      if (!started) begin
        phase_unwrapped = code;
        started = 1;
      end else begin
        step = ((code - last_code + 64) & 127) - 64;
        phase_unwrapped += step;
      end
      last_code = code;
    endfunction

    function real instant(longint n, int slice);
      real nominal;
      real jitter;
      nominal = (real'(n) + real'(phase_unwrapped) / POINTS_PER_UI) * (1.0 - ppm * 1.0e-6);
      jitter = 0.0;
      if (jitter_pp != 0.0)
        jitter = 0.5 * jitter_pp * $sin(2.0 * PI * jitter_frequency * real'(n) / SYMBOL_RATE + jitter_phase);
      return start_offset + nominal + jitter + residual(TRIM_SKEW, slice);
    endfunction

    // One block with the codes as the lane drove them 1 + L_ext edges ago
    function void sample_block(int code, int vga_code, ref byte samples[]);
      real g;
      real slice_gain;
      real s;
      real value;
      longint n;
      longint quantized;
      follow_code(code);
      g = gain(vga_code);
      for (int slice = 0; slice < nsym; slice++) begin
        n = block * nsym + slice;
        s = instant(n, slice);
        if (slice == 0) first_instant = s;
        slice_gain = 1.0 + residual(TRIM_GAIN, slice);
        value = g * slice_gain * (amplitude * channel.waveform(s) + channel.noise()) + residual(TRIM_OFFSET, slice);
        quantized = longint'($floor(value + 0.5));
        if (quantized > 63) quantized = 63;
        if (quantized < -64) quantized = -64;
        samples[slice] = byte'(quantized);
      end
      block++;
    endfunction
  endclass

  // PCS SINK
  class erx_tb_pcs_sink;
    int nsym;
    erx_tb_channel channel;
    bit aligned;
    longint delay;  // transmitted symbol = received position - delay
    longint symbols;
    longint symbol_errors;
    longint bits;
    longint bit_errors;
    int alignments;
    longint first_aligned;
    bit hint_valid;
    longint hint;  // expected delay, searched first and alone
    bit burst_on;  // compared symbols enter the burst window
    int burst_worst;  // most errors seen in one burst window
    longint burst_symbols;
    local byte received[HISTORY];  // level index, -1 if invalid
    local longint newest;
    local int window_errors;
    local int window_count;
    local bit burst_flags[BURST_WINDOW];
    local int burst_next;
    local int burst_sum;

    localparam int SEARCH_LENGTH = 64;
    localparam int LOSS_WINDOW = 256;
    localparam int LOSS_ERRORS = 64;
    localparam int HINT_RANGE = 32;

    function new(erx_tb_channel channel, int nsym);
      burst_on = 0;
      burst_worst = 0;
      burst_symbols = 0;
      burst_restart();
      this.channel = channel;
      this.nsym = nsym;
      aligned = 0;
      delay = 0;
      symbols = 0;
      symbol_errors = 0;
      bits = 0;
      bit_errors = 0;
      alignments = 0;
      first_aligned = -1;
      hint_valid = 0;
      hint = 0;
      newest = -1;
      window_errors = 0;
      window_count = 0;
      foreach (received[i]) received[i] = -1;
    endfunction

    // The burst window starts empty whenever it is switched back on
    function void burst_restart();
      foreach (burst_flags[i]) burst_flags[i] = 0;
      burst_next = 0;
      burst_sum = 0;
    endfunction

    function void clear_counts();
      symbols = 0;
      symbol_errors = 0;
      bits = 0;
      bit_errors = 0;
    endfunction

    // gray holds symbol 0 first, each pair as {MSB, LSB}
    function void receive(longint cycle, bit valid, bit [1:0] gray[]);
      longint position;
      for (int i = 0; i < nsym; i++) begin
        position = cycle * nsym + i;
        received[position[HISTORY_BITS-1:0]] = valid ? byte'(gray_to_level(gray[i])) : -1;
        newest = position;
        if (!valid) continue;
        if (!aligned) begin
          if (i == nsym - 1 || (i + 1) % SEARCH_LENGTH == 0) search();
        end else begin
          compare(position);
        end
      end
    endfunction

    local function void compare(longint position);
      int sent;
      int seen;
      bit [1:0] difference;
      sent = channel.symbol(position - delay);
      seen = received[position[HISTORY_BITS-1:0]];
      if (sent < 0) return;
      symbols++;
      bits += 2;
      window_count++;
      if (sent != seen) begin
        symbol_errors++;
        window_errors++;
        difference = level_to_gray(sent) ^ level_to_gray(seen);
        bit_errors += difference[0] + difference[1];
      end
      if (burst_on) begin
        burst_sum += int'(sent != seen) - int'(burst_flags[burst_next]);
        burst_flags[burst_next] = sent != seen;
        burst_next = (burst_next + 1) % BURST_WINDOW;
        burst_symbols++;
        if (burst_sum > burst_worst) burst_worst = burst_sum;
      end
      if (window_count == LOSS_WINDOW) begin
        if (window_errors > LOSS_ERRORS) aligned = 0;
        window_count = 0;
        window_errors = 0;
      end
    endfunction

    // Search every delay that the symbol history still covers. A window
    // without a level change is skipped, because it matches anywhere.
    local function void search();
      longint start;
      longint low;
      longint high;
      bit varied;
      bit match;
      start = newest - SEARCH_LENGTH + 1;
      if (start < 0) return;
      varied = 0;
      for (longint j = start; j <= newest; j++) begin
        if (received[j[HISTORY_BITS-1:0]] < 0) return;
        if (received[j[HISTORY_BITS-1:0]] != received[start[HISTORY_BITS-1:0]]) varied = 1;
      end
      if (!varied) return;
      low = newest - channel.next_symbol + 1;
      high = start - (channel.next_symbol - HISTORY) - 1;
      if (hint_valid) begin
        if (hint - HINT_RANGE > low) low = hint - HINT_RANGE;
        if (hint + HINT_RANGE < high) high = hint + HINT_RANGE;
      end
      for (longint d = low; d <= high; d++) begin
        match = 1;
        for (longint j = start; j <= newest; j++) begin
          if (channel.symbol(j - d) != received[j[HISTORY_BITS-1:0]]) begin
            match = 0;
            break;
          end
        end
        if (match) begin
          aligned = 1;
          delay = d;
          alignments++;
          if (first_aligned < 0) first_aligned = newest;
          window_count = 0;
          window_errors = 0;
          return;
        end
      end
    endfunction
  endclass

  // PRBS31 CHECKER
  // Bit-bus checker with the HUNT and SYNC rules of the lane's own. It
  // counts symbols with a bit error in the same burst window as the sink,
  // and a resync request sends it back to HUNT.
  class erx_tb_prbs_checker;
    int nsym;
    bit synced;
    bit burst_on;
    int burst_worst;
    longint burst_symbols;
    longint error_symbols;
    int hunts;  // returns to HUNT from SYNC on errors
    local bit [30:0] state;  // newest bit in bit 0
    local int window_blocks;
    local int window_errors;
    local bit burst_flags[BURST_WINDOW];
    local int burst_next;
    local int burst_sum;

    localparam int WINDOW_BLOCKS = 16;
    localparam int THRESHOLD = 64;

    function new(int nsym);
      this.nsym = nsym;
      synced = 0;
      burst_on = 0;
      burst_worst = 0;
      burst_symbols = 0;
      error_symbols = 0;
      hunts = 0;
      state = 0;
      window_blocks = 0;
      window_errors = 0;
      burst_restart();
    endfunction

    function void burst_restart();
      foreach (burst_flags[i]) burst_flags[i] = 0;
      burst_next = 0;
      burst_sum = 0;
    endfunction

    function void resync();
      synced = 0;
    endfunction

    local function bit advance();
      bit value;
      value = state[30] ^ state[27];
      state = {state[29:0], value};
      return value;
    endfunction

    // gray holds symbol 0 first, each pair as {MSB, LSB}
    function void receive(bit valid, bit [1:0] gray[]);
      int errors;
      bit symbol_error;
      if (!synced) begin
        if (!valid) return;
        foreach (gray[i]) state = {state[28:0], gray[i]};
        if (state == 0) return;
        synced = 1;
        window_blocks = 0;
        window_errors = 0;
        return;
      end
      errors = 0;
      foreach (gray[i]) begin
        symbol_error = 0;
        for (int j = 1; j >= 0; j--) if (advance() != gray[i][j] && valid) symbol_error = 1;
        if (!valid) continue;
        errors += int'(symbol_error);
        if (burst_on) begin
          burst_sum += int'(symbol_error) - int'(burst_flags[burst_next]);
          burst_flags[burst_next] = symbol_error;
          burst_next = (burst_next + 1) % BURST_WINDOW;
          burst_symbols++;
          if (burst_sum > burst_worst) burst_worst = burst_sum;
        end
      end
      if (!valid) return;
      error_symbols += errors;
      window_errors += errors;
      window_blocks++;
      if (window_errors >= THRESHOLD) begin
        synced = 0;
        hunts++;
      end else if (window_blocks == WINDOW_BLOCKS) begin
        window_blocks = 0;
        window_errors = 0;
      end
    endfunction
  endclass

endpackage
