`include "hdfe_defs.vh"

module hdfe_ne_grid #(
    parameter integer NUM_COEF  = 40,
    parameter integer NUM_LANES = 64,
    parameter integer TILE      = 8
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    kill,
    input  wire                                    clear,
    input  wire [                             3:0] pass_index,
    input  wire                                    slot_valid,
    input  wire                                    slot_last,
    input  wire [(NUM_COEF+1)*`HDFE_NE_SLOT_W-1:0] slots,
    input  wire                                    shift_next,
    output wire                                    acc_last,
    output wire [              `HDFE_NE_ACC_W-1:0] head_re,
    output wire [              `HDFE_NE_ACC_W-1:0] head_im
);

  localparam integer SW = `HDFE_NE_SLOT_W;
  localparam integer ACC_W = `HDFE_NE_ACC_W;
  localparam integer CROSS = `HDFE_NE_CROSS_LANES;
  localparam integer CHAIN = NUM_LANES + CROSS;
  localparam integer PASS_SLOTS = 16;
  localparam integer TARGET = NUM_COEF;
  localparam integer ZERO = NUM_COEF + 1;
  localparam integer DEPTH = 4;

  // entry sequence: off-diagonal tiles, then diagonal triangles
  localparam integer BLOCKS = NUM_COEF / TILE;
  localparam integer TILE_ENTRIES = (BLOCKS * (BLOCKS - 1) / 2) * TILE * TILE;
  localparam integer TRIANGLE = TILE * (TILE + 1) / 2;
  localparam integer ENTRIES = NUM_COEF * (NUM_COEF + 1) / 2;
  localparam integer PASSES = (ENTRIES + NUM_LANES - 1) / NUM_LANES;

  // row and column coefficient of entry, as row * 64 + column, -1 past the end
  function integer entry_pair;
    input integer entry;
    integer tile;
    integer rest;
    integer count;
    integer row_block;
    integer col_block;
    integer found_row;
    integer found_col;
    integer block;
    integer col;
    integer local_col;
    begin
      entry_pair = -1;
      if (entry < TILE_ENTRIES) begin
        tile = entry / (TILE * TILE);
        rest = entry % (TILE * TILE);
        count = 0;
        found_row = 0;
        found_col = 0;
        for (row_block = 0; row_block < BLOCKS; row_block = row_block + 1) begin
          for (col_block = row_block + 1; col_block < BLOCKS; col_block = col_block + 1) begin
            if (count == tile) begin
              found_row = row_block;
              found_col = col_block;
            end
            count = count + 1;
          end
        end
        entry_pair = (TILE * found_row + rest / TILE) * 64 + TILE * found_col + rest % TILE;
      end else if (entry < ENTRIES) begin
        block = (entry - TILE_ENTRIES) / TRIANGLE;
        rest = (entry - TILE_ENTRIES) % TRIANGLE;
        local_col = 0;
        for (col = 0; col < TILE; col = col + 1) begin
          if (col * (col + 1) / 2 <= rest) local_col = col;
        end
        entry_pair = (TILE * block + rest - local_col * (local_col + 1) / 2) * 64 +
            TILE * block + local_col;
      end
    end
  endfunction

  // operand slot of a lane in a pass, x or y
  function integer lane_slot;
    input integer pass;
    input integer lane;
    input integer want_y;
    integer pair;
    integer index;
    begin
      if (pass >= PASSES) begin
        lane_slot = ZERO;
      end else if (lane < NUM_LANES) begin
        pair = entry_pair(pass * NUM_LANES + lane);
        if (pair < 0) lane_slot = ZERO;
        else lane_slot = (want_y != 0) ? pair % 64 : pair / 64;
      end else begin
        index = CROSS * pass + lane - NUM_LANES;
        if (index > NUM_COEF) lane_slot = ZERO;
        else lane_slot = (want_y != 0) ? TARGET : index;
      end
    end
  endfunction

  // term valid at the accumulators
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] last_reg;

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      valid_reg <= {DEPTH{1'b0}};
      last_reg  <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= {valid_reg[DEPTH-2:0], slot_valid};
      last_reg  <= {last_reg[DEPTH-2:0], slot_last};
    end
  end

  wire add_next = valid_reg[DEPTH-2];
  wire [(NUM_COEF+2)*SW-1:0] operands = {{SW{1'b0}}, slots};
  wire [ACC_W-1:0] chain_re[0:CHAIN];
  wire [ACC_W-1:0] chain_im[0:CHAIN];

  assign chain_re[CHAIN] = {ACC_W{1'b0}};
  assign chain_im[CHAIN] = {ACC_W{1'b0}};

  genvar lane;
  genvar pass;
  generate
    for (lane = 0; lane < CHAIN; lane = lane + 1) begin : g_lane
      wire [PASS_SLOTS*SW-1:0] pick_x;
      wire [PASS_SLOTS*SW-1:0] pick_y;
      reg  [           SW-1:0] x_reg;
      reg  [           SW-1:0] y_reg;
      reg                      clear_reg;
      reg                      add_reg;
      reg                      shift_reg;
      reg  [              3:0] pass_reg;

      for (pass = 0; pass < PASS_SLOTS; pass = pass + 1) begin : g_pass
        localparam integer SLOT_X = lane_slot(pass, lane, 0);
        localparam integer SLOT_Y = lane_slot(pass, lane, 1);
        assign pick_x[pass*SW+:SW] = operands[SLOT_X*SW+:SW];
        assign pick_y[pass*SW+:SW] = operands[SLOT_Y*SW+:SW];
      end

      // lane control
      always @(posedge clk) begin
        if (!rst_n || kill) begin
          add_reg   <= 1'b0;
          shift_reg <= 1'b0;
        end else begin
          add_reg   <= add_next;
          shift_reg <= shift_next;
        end
      end

      // the lanes are idle in the cycle after a clear, and the pass index
      // is held for the whole pass, so both can arrive a cycle late
      always @(posedge clk) begin
        clear_reg <= clear;
        pass_reg  <= pass_index;
        x_reg     <= pick_x[pass_reg*SW+:SW];
        y_reg     <= pick_y[pass_reg*SW+:SW];
      end

      hdfe_ne_lane u_lane (
          .clk    (clk),
          .clear  (clear_reg),
          .add    (add_reg),
          .shift  (shift_reg),
          .x      (x_reg),
          .y      (y_reg),
          .next_re(chain_re[lane+1]),
          .next_im(chain_im[lane+1]),
          .acc_re (chain_re[lane]),
          .acc_im (chain_im[lane])
      );
    end
  endgenerate

  assign acc_last = last_reg[DEPTH-1];
  assign head_re  = chain_re[0];
  assign head_im  = chain_im[0];

endmodule
