// Histogram of one FFE output slice per block in a read-modify-write RAM.
`default_nettype none

module erx_mon_hist #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    soft_rst,
    ffe_y_valid,
    ffe_y,
    csr_hist_run,
    csr_hist_len,
    csr_hist_clear,
    csr_hist_read,
    csr_hist_addr,
    hist_sat_event,
    mon_hist_ready,
    mon_hist_data,
    mon_hist_busy,
    mon_hist_done
);

  `include "erx_params.vh"

  localparam integer BIN_W = $clog2(ERX_HIST_BINS);
  localparam integer WORD_W = $clog2(ERX_HIST_WORDS);
  localparam integer LANES = ERX_HIST_RAM_W / ERX_HIST_W;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer HPOS_W = $clog2(NSYM);
  localparam integer LEN_W = 32;

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire ffe_y_valid;
  input wire [ERX_Y_W*NSYM-1:0] ffe_y;
  input wire csr_hist_run;
  input wire [LEN_W-1:0] csr_hist_len;
  input wire csr_hist_clear;
  input wire csr_hist_read;
  input wire [BIN_W-1:0] csr_hist_addr;
  output reg hist_sat_event;
  output reg mon_hist_ready;
  output reg [ERX_HIST_W-1:0] mon_hist_data;
  output wire mon_hist_busy;
  output reg mon_hist_done;

  // ZEROING SWEEP
  reg hist_busy;
  reg [WORD_W-1:0] hist_sweep_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_busy       <= 1'b1;
      hist_sweep_addr <= {WORD_W{1'b0}};
    end else if (soft_rst || csr_hist_clear) begin
      hist_busy       <= 1'b1;
      hist_sweep_addr <= {WORD_W{1'b0}};
    end else if (hist_busy) begin
      hist_busy       <= ~&hist_sweep_addr;
      hist_sweep_addr <= hist_sweep_addr + 1'b1;
    end
  end

  assign mon_hist_busy = hist_busy;

  // SAMPLE SELECTION
  reg [HPOS_W-1:0] hist_position;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_position <= {HPOS_W{1'b0}};
    end else if (soft_rst) begin
      hist_position <= {HPOS_W{1'b0}};
    end else begin
      hist_position <= hist_position + 1'b1;
    end
  end

  wire [ERX_Y_W-1:0] hist_sample = ffe_y[hist_position*ERX_Y_W+:ERX_Y_W];
  wire [BIN_W-1:0] hist_bin = {~hist_sample[ERX_Y_W-1], hist_sample[ERX_Y_W-2:0]};
  wire hist_take = csr_hist_run & ffe_y_valid & ~hist_busy & ~mon_hist_done & ~csr_hist_clear;

  // RUN LENGTH
  // The sample that completes a run blocks the next cycle too, because RUN
  // falls one edge after mon_hist_done.
  reg [LEN_W-1:0] hist_samples;
  wire [LEN_W-1:0] hist_samples_next = hist_samples + 1'b1;
  wire hist_last = hist_take & (|csr_hist_len) & (hist_samples_next >= csr_hist_len);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_samples  <= {LEN_W{1'b0}};
      mon_hist_done <= 1'b0;
    end else if (soft_rst || csr_hist_clear) begin
      hist_samples  <= {LEN_W{1'b0}};
      mon_hist_done <= 1'b0;
    end else begin
      mon_hist_done <= hist_last;
      if (!csr_hist_run || hist_last) begin
        hist_samples <= {LEN_W{1'b0}};
      end else if (hist_take) begin
        hist_samples <= hist_samples_next;
      end
    end
  end

  // READ-MODIFY-WRITE PIPELINE
  // Stage 1 reads the word, stage 2 adds one and writes it back. The write
  // of the previous sample lands at the edge that reads this one, so that
  // word is forwarded from the last write instead of the RAM.
  reg hist_valid_s1;
  reg hist_valid_s2;
  reg [BIN_W-1:0] hist_bin_s1;
  reg [BIN_W-1:0] hist_bin_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_s1 <= 1'b0;
      hist_valid_s2 <= 1'b0;
    end else if (soft_rst || csr_hist_clear) begin
      hist_valid_s1 <= 1'b0;
      hist_valid_s2 <= 1'b0;
    end else begin
      hist_valid_s1 <= hist_take;
      hist_valid_s2 <= hist_valid_s1;
    end
  end

  always @(posedge clk) begin
    hist_bin_s1 <= hist_bin;
    hist_bin_s2 <= hist_bin_s1;
  end

  // APB READ
  // A read waits for the sweep and for samples still in the pipeline, and is
  // served once per request.
  reg hist_read_served;
  reg hist_read_pending;
  reg [LANE_W-1:0] hist_read_lane;
  wire hist_read_issue = csr_hist_read & ~hist_read_served & ~hist_busy &
      ~hist_valid_s1 & ~hist_valid_s2;

  // RAM PORTS
  wire ram_rd_en = hist_valid_s1 | hist_read_issue;
  wire [WORD_W-1:0] ram_rd_addr = hist_valid_s1 ? hist_bin_s1[BIN_W-1:LANE_W] :
      csr_hist_addr[BIN_W-1:LANE_W];
  wire [ERX_HIST_RAM_W-1:0] ram_rd_data;
  wire ram_wr_en;
  wire [WORD_W-1:0] ram_wr_addr;
  wire [ERX_HIST_RAM_W-1:0] ram_wr_data;

  erx_ram_1r1w u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // INCREMENT
  reg hist_last_valid;
  reg [WORD_W-1:0] hist_last_addr;
  reg [ERX_HIST_RAM_W-1:0] hist_last_data;

  wire hist_forward = hist_last_valid & (hist_last_addr == hist_bin_s2[BIN_W-1:LANE_W]);
  wire [ERX_HIST_RAM_W-1:0] hist_word_s2 = hist_forward ? hist_last_data : ram_rd_data;
  wire [LANE_W-1:0] hist_lane_s2 = hist_bin_s2[LANE_W-1:0];
  wire [ERX_HIST_W-1:0] hist_count_s2 = hist_word_s2[hist_lane_s2*ERX_HIST_W+:ERX_HIST_W];
  wire hist_full_s2 = &hist_count_s2;
  wire [ERX_HIST_W-1:0] hist_count_new = hist_count_s2 + {{(ERX_HIST_W - 1) {1'b0}}, ~hist_full_s2};
  wire [ERX_HIST_RAM_W-1:0] hist_word_new;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign hist_word_new[lane*ERX_HIST_W+:ERX_HIST_W] = (hist_lane_s2 == lane) ? hist_count_new :
          hist_word_s2[lane*ERX_HIST_W+:ERX_HIST_W];
    end
  endgenerate

  assign ram_wr_en   = hist_busy | hist_valid_s2;
  assign ram_wr_addr = hist_busy ? hist_sweep_addr : hist_bin_s2[BIN_W-1:LANE_W];
  assign ram_wr_data = hist_busy ? {ERX_HIST_RAM_W{1'b0}} : hist_word_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_last_valid <= 1'b0;
      hist_sat_event  <= 1'b0;
    end else if (soft_rst) begin
      hist_last_valid <= 1'b0;
      hist_sat_event  <= 1'b0;
    end else begin
      hist_last_valid <= ram_wr_en;
      hist_sat_event  <= hist_valid_s2 & hist_full_s2;
    end
  end

  always @(posedge clk) begin
    hist_last_addr <= ram_wr_addr;
    hist_last_data <= ram_wr_data;
  end

  // READ RESPONSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_read_served  <= 1'b0;
      hist_read_pending <= 1'b0;
      mon_hist_ready    <= 1'b0;
    end else if (soft_rst) begin
      hist_read_served  <= 1'b0;
      hist_read_pending <= 1'b0;
      mon_hist_ready    <= 1'b0;
    end else begin
      hist_read_served  <= csr_hist_read & (hist_read_served | hist_read_issue);
      hist_read_pending <= hist_read_issue;
      mon_hist_ready    <= hist_read_pending;
    end
  end

  always @(posedge clk) begin
    if (hist_read_issue) begin
      hist_read_lane <= csr_hist_addr[LANE_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_hist_data <= {ERX_HIST_W{1'b0}};
    end else if (soft_rst) begin
      mon_hist_data <= {ERX_HIST_W{1'b0}};
    end else if (hist_read_pending) begin
      mon_hist_data <= ram_rd_data[hist_read_lane*ERX_HIST_W+:ERX_HIST_W];
    end
  end

endmodule

`default_nettype wire
