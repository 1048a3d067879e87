// Wallace tree of carry-save rows that reduces ROWS addends to OUT_ROWS rows.
`default_nettype none

module erx_cdr_csa_tree #(
    parameter integer ROWS     = 3,
    parameter integer WIDTH    = 27,
    parameter integer OUT_ROWS = 2
) (
    input  wire [    ROWS*WIDTH-1:0] tree_rows,
    output wire [OUT_ROWS*WIDTH-1:0] tree_out
);

  localparam integer MAX_LEVELS = 64;

  // rows left after a number of 3:2 levels
  function integer rows_after;
    input integer rows;
    input integer levels;
    integer level;
    begin
      rows_after = rows;
      for (level = 0; level < levels; level = level + 1) begin
        if (rows_after > OUT_ROWS) begin
          rows_after = 2 * (rows_after / 3) + rows_after % 3;
        end
      end
    end
  endfunction

  function integer level_count;
    input integer rows;
    integer level;
    begin
      level_count = 0;
      for (level = 0; level < MAX_LEVELS; level = level + 1) begin
        if (rows_after(rows, level) > OUT_ROWS) begin
          level_count = level + 1;
        end
      end
    end
  endfunction

  localparam integer LEVELS = level_count(ROWS);
  localparam integer LAST_ROWS = rows_after(ROWS, LEVELS);

  genvar level;
  genvar group;
  genvar extra;

  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : gen_level
      localparam integer LEVEL_ROWS = rows_after(ROWS, level);

      wire [LEVEL_ROWS*WIDTH-1:0] level_rows;

      if (level == 0) begin : gen_input
        assign level_rows = tree_rows;
      end else begin : gen_reduce
        localparam integer IN_ROWS = rows_after(ROWS, level - 1);
        localparam integer GROUPS = IN_ROWS / 3;
        localparam integer EXTRA = IN_ROWS - 3 * GROUPS;

        // compress each group of three
        for (group = 0; group < GROUPS; group = group + 1) begin : gen_group
          erx_cdr_csa #(
              .WIDTH(WIDTH)
          ) u_csa (
              .csa_a    (gen_level[level-1].level_rows[(3*group)*WIDTH+:WIDTH]),
              .csa_b    (gen_level[level-1].level_rows[(3*group+1)*WIDTH+:WIDTH]),
              .csa_c    (gen_level[level-1].level_rows[(3*group+2)*WIDTH+:WIDTH]),
              .csa_sum  (level_rows[(2*group)*WIDTH+:WIDTH]),
              .csa_carry(level_rows[(2*group+1)*WIDTH+:WIDTH])
          );
        end

        // leftover rows pass to the next level
        for (extra = 0; extra < EXTRA; extra = extra + 1) begin : gen_extra
          assign level_rows[(2*GROUPS+extra)*WIDTH+:WIDTH] =
              gen_level[level-1].level_rows[(3*GROUPS+extra)*WIDTH+:WIDTH];
        end
      end
    end

    // a tree with fewer rows than asked for pads with zero rows
    if (LAST_ROWS < OUT_ROWS) begin : gen_pad
      assign tree_out = {{((OUT_ROWS - LAST_ROWS) * WIDTH) {1'b0}}, gen_level[LEVELS].level_rows};
    end else begin : gen_full
      assign tree_out = gen_level[LEVELS].level_rows;
    end
  endgenerate

endmodule

`default_nettype wire
