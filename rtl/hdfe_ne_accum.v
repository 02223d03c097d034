`include "hdfe_defs.vh"

module hdfe_ne_accum #(
    parameter integer NUM_COEF  = 40,
    parameter integer NUM_LUT   = 12,
    parameter integer NUM_LANES = 64
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         abort,
    input  wire                         start,
    output wire                         done,
    input  wire [       NUM_COEF*7-1:0] coef_map,
    input  wire [        NUM_LUT*6-1:0] dpd_delay,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `HDFE_FP_W-1:0] z_peak,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         pass_req,
    input  wire                         str_valid,
    input  wire [      2*`HDFE_Z_W-1:0] str_z,
    input  wire [                 31:0] str_u,
    input  wire                         str_last,
    output wire                         mat_we,
    output wire [ `HDFE_MAT_ADDR_W-1:0] mat_waddr,
    output wire [`HDFE_MAT_ENTRY_W-1:0] mat_wdata,
    output wire [                  7:0] passes,
    output wire [                 31:0] cycles,
    output wire [                 31:0] valid_count
);

  localparam integer SW = `HDFE_NE_SLOT_W;
  localparam integer ACC_W = `HDFE_NE_ACC_W;
  localparam integer EXP_W = `HDFE_NE_EXP_W;
  localparam integer FP_W = `HDFE_FP_W;
  localparam integer CROSS = `HDFE_NE_CROSS_LANES;
  localparam integer CHAIN = NUM_LANES + CROSS;
  localparam integer ENTRIES = NUM_COEF * (NUM_COEF + 1) / 2;
  localparam integer PASSES = (ENTRIES + NUM_LANES - 1) / NUM_LANES;
  localparam integer FILL_FIRST = ENTRIES + NUM_COEF + 1;
  localparam integer FILL_LAST = `HDFE_MAT_WORDS - 1;
  localparam integer PROD_FRAC = 34;
  localparam signed [4:0] Q_MIN = -5'sd14;
  localparam signed [4:0] Q_MAX = 5'sd3;
  localparam integer CONV_LAT = 5;
  localparam integer DONE_WAIT = CONV_LAT + 3;
  localparam integer IDX_W = 6;
  localparam integer STEP_W = 7;
  localparam integer BLK_W = 3;

  function integer tile_size;
    input integer lanes;
    integer size;
    integer step;
    begin
      size = 1;
      for (step = 0; step < 8; step = step + 1) begin
        if ((4 * size * size) <= lanes) size = 2 * size;
      end
      tile_size = size;
    end
  endfunction

  localparam integer TILE = tile_size(NUM_LANES);
  localparam integer BLOCKS = NUM_COEF / TILE;
  localparam integer CHAIN_LAST = CHAIN - 1;
  localparam integer PASS_FINAL = PASSES - 1;
  localparam integer NORM_ENTRY = ENTRIES + NUM_COEF;
  localparam integer TILE_LAST = TILE - 1;
  localparam integer BLOCK_LAST = BLOCKS - 1;
  localparam integer BLOCK_ROW_LAST = BLOCKS - 2;
  localparam [STEP_W-1:0] STEP_LAST = CHAIN_LAST[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_CROSS = NUM_LANES[STEP_W-1:0];
  localparam [3:0] PASS_LAST = PASS_FINAL[3:0];
  localparam [9:0] ENTRY_COUNT = ENTRIES[9:0];
  localparam [9:0] NORM_ADDR = NORM_ENTRY[9:0];
  localparam [IDX_W:0] CROSS_LAST = NUM_COEF[IDX_W:0];
  localparam [BLK_W-1:0] SUB_LAST = TILE_LAST[BLK_W-1:0];
  localparam [BLK_W-1:0] BLK_LAST = BLOCK_LAST[BLK_W-1:0];
  localparam [BLK_W-1:0] BLK_ROW_LAST = BLOCK_ROW_LAST[BLK_W-1:0];
  localparam [3:0] LUT_COUNT = NUM_LUT[3:0];
  localparam [EXP_W-1:0] FRAC_EXP = PROD_FRAC[EXP_W-1:0];
  localparam integer POWERS = 8;
  localparam integer FRAC_W = 4;
  localparam integer DROP_W = 3;

  // T_k, the mantissa of z_peak at 2^(k/8), k = 7 down to 0
  localparam [8*23-1:0] ENVELOPE_STEPS = {
    23'd6996166, 23'd5719292, 23'd4548394, 23'd3474675, 23'd2490070, 23'd1587184, 23'd759233, 23'd0
  };

  function [3:0] steps_below;
    input [22:0] mantissa;
    integer step;
    begin
      steps_below = 4'd0;
      for (step = 0; step < 8; step = step + 1) begin
        if (mantissa > ENVELOPE_STEPS[step*23+:23]) steps_below = steps_below + 4'd1;
      end
    end
  endfunction

  // states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_EXPONENT = 3'd2;
  localparam [2:0] ST_REQUEST = 3'd3;
  localparam [2:0] ST_STREAM = 3'd4;
  localparam [2:0] ST_SETTLE = 3'd5;
  localparam [2:0] ST_WRITE = 3'd6;
  localparam [2:0] ST_FINISH = 3'd7;

  reg [2:0] state_reg;
  reg [3:0] pass_reg;
  reg [STEP_W-1:0] step_reg;
  reg [3:0] wait_reg;
  reg pass_req_reg;
  reg done_reg;
  reg [7:0] passes_reg;
  reg [31:0] cycles_reg;
  reg [31:0] valid_count_reg;

  wire start_accept = (state_reg == ST_IDLE) && start;
  wire kill = abort;
  wire acc_last;
  wire fill_active;
  wire [15:0] term_count;
  wire last_step = (step_reg == STEP_LAST);
  wire final_pass = (pass_reg == PASS_LAST);

  // settings of the accumulation
  reg [NUM_COEF*7-1:0] coef_map_reg;
  reg [NUM_LUT*6-1:0] dpd_delay_reg;
  reg [7:0] peak_exp_reg;
  reg [22:0] peak_mant_reg;
  reg signed [4:0] q_reg;
  reg [FRAC_W-1:0] frac_reg;
  reg signed [5:0] norm_shift_reg;
  reg [POWERS-3:0] power_shift_reg;
  reg [NUM_COEF*10-1:0] coef_sel_reg;
  reg [NUM_COEF*EXP_W-1:0] col_exp_reg;

  always @(posedge clk) begin
    if (start_accept) begin
      coef_map_reg  <= coef_map;
      dpd_delay_reg <= dpd_delay;
      peak_exp_reg  <= z_peak[30:23];
      peak_mant_reg <= z_peak[22:0];
    end
  end

  // block exponent from the peak envelope
  wire signed [9:0] peak_field = {2'b00, peak_exp_reg};
  wire signed [9:0] half_exp = (peak_field - 10'sd125) >>> 1;
  wire signed [9:0] q_min_wide = {{5{Q_MIN[4]}}, Q_MIN};
  wire signed [9:0] q_max_wide = {5'd0, Q_MAX};

  always @(posedge clk) begin
    if (state_reg == ST_SETUP) begin
      if (peak_exp_reg == 8'd0) q_reg <= Q_MIN;
      else if (peak_exp_reg == 8'hff) q_reg <= Q_MAX;
      else if (half_exp < q_min_wide) q_reg <= Q_MIN;
      else if (half_exp > q_max_wide) q_reg <= Q_MAX;
      else q_reg <= half_exp[4:0];
    end
  end

  // headroom of the peak envelope below 2^q in sixteenths of an octave
  wire q_clamped = (peak_exp_reg == 8'd0) || (peak_exp_reg == 8'hff) ||
      (half_exp < q_min_wide) || (half_exp > q_max_wide);
  wire [3:0] peak_steps = steps_below(peak_mant_reg);
  wire [3:0] frac_even = (peak_steps == 4'd0) ? 4'd15 : 4'd15 - peak_steps + 4'd1;
  wire [3:0] frac_odd = 4'd8 - peak_steps;

  always @(posedge clk) begin
    if (state_reg == ST_SETUP) begin
      if (q_clamped) frac_reg <= {FRAC_W{1'b0}};
      else if (peak_exp_reg[0]) frac_reg <= frac_even;
      else frac_reg <= frac_odd;
    end
  end

  // block exponent and envelope shift of every power
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POWERS*DROP_W-1:0] drops;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ POWERS*EXP_W-1:0] power_exps;

  genvar power_index;
  generate
    for (power_index = 0; power_index < POWERS; power_index = power_index + 1) begin : g_power
      localparam [2:0] POWER = power_index;
      localparam signed [4:0] POWER_PLUS = power_index + 1;

      /* verilator lint_off UNUSEDSIGNAL */
      wire [6:0] scaled = POWER * frac_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [9:0] power_exp = q_reg * POWER_PLUS - $signed({7'd0, scaled[6:4]});

      assign drops[power_index*DROP_W+:DROP_W] = scaled[6:4];
      assign power_exps[power_index*EXP_W+:EXP_W] = power_exp[EXP_W-1:0];
    end
  endgenerate

  genvar coef;
  generate
    for (coef = 0; coef < NUM_COEF; coef = coef + 1) begin : g_sel
      wire [3:0] lut = coef_map_reg[coef*7+:4];
      wire [2:0] power = coef_map_reg[coef*7+4+:3];
      wire absent = (lut >= LUT_COUNT);
      wire [5:0] delays = absent ? 6'd0 : dpd_delay_reg[lut*6+:6];

      always @(posedge clk) begin
        if (state_reg == ST_SETUP) begin
          coef_sel_reg[coef*10+:10] <= {absent, power, delays};
        end
        if (state_reg == ST_EXPONENT) begin
          col_exp_reg[coef*EXP_W+:EXP_W] <= power_exps[power*EXP_W+:EXP_W];
        end
      end
    end
  endgenerate

  // every difference of drops below is 0 or 1, so its lowest bit is the
  // extra shift of that power
  wire [DROP_W-1:0] drop_2 = drops[2*DROP_W+:DROP_W];
  wire [DROP_W-1:0] drop_3 = drops[3*DROP_W+:DROP_W];
  wire [DROP_W-1:0] drop_4 = drops[4*DROP_W+:DROP_W];
  wire [DROP_W-1:0] drop_5 = drops[5*DROP_W+:DROP_W];
  wire [DROP_W-1:0] drop_6 = drops[6*DROP_W+:DROP_W];
  wire [DROP_W-1:0] drop_7 = drops[7*DROP_W+:DROP_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DROP_W-1:0] extra_3 = drop_3 - drop_2;
  wire [DROP_W-1:0] extra_4 = drop_4 - {drop_2[DROP_W-2:0], 1'b0};
  wire [DROP_W-1:0] extra_5 = drop_5 - drop_4;
  wire [DROP_W-1:0] extra_6 = drop_6 - drop_4 - drop_2;
  wire [DROP_W-1:0] extra_7 = drop_7 - drop_4 - drop_3;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (state_reg == ST_EXPONENT) begin
      norm_shift_reg  <= 6'sd2 - {q_reg[4], q_reg};
      power_shift_reg <= {extra_7[0], extra_6[0], extra_5[0], extra_4[0], extra_3[0], drop_2[0]};
    end
  end

  // control
  always @(posedge clk) begin
    if (!rst_n || kill) begin
      state_reg    <= ST_IDLE;
      pass_reg     <= 4'd0;
      step_reg     <= {STEP_W{1'b0}};
      wait_reg     <= 4'd0;
      pass_req_reg <= 1'b0;
      done_reg     <= 1'b0;
    end else begin
      pass_req_reg <= 1'b0;
      done_reg     <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_SETUP;
            pass_reg  <= 4'd0;
          end
        end
        ST_SETUP:   state_reg <= ST_EXPONENT;
        ST_EXPONENT: begin
          state_reg    <= ST_REQUEST;
          pass_req_reg <= 1'b1;
        end
        ST_REQUEST: state_reg <= ST_STREAM;
        ST_STREAM: begin
          if (acc_last) state_reg <= ST_SETTLE;
        end
        ST_SETTLE: begin
          // the last carry lands in this cycle
          if (!fill_active) begin
            state_reg <= ST_WRITE;
            step_reg  <= {STEP_W{1'b0}};
          end
        end
        ST_WRITE: begin
          step_reg <= step_reg + 1'b1;
          if (last_step) begin
            if (final_pass) begin
              state_reg <= ST_FINISH;
              wait_reg  <= DONE_WAIT[3:0];
            end else begin
              state_reg    <= ST_REQUEST;
              pass_reg     <= pass_reg + 4'd1;
              pass_req_reg <= 1'b1;
            end
          end
        end
        ST_FINISH: begin
          wait_reg <= wait_reg - 4'd1;
          if (wait_reg == 4'd1) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end
        default:    state_reg <= ST_IDLE;
      endcase
    end
  end

  // counters seen at the ports
  always @(posedge clk) begin
    if (!rst_n) begin
      passes_reg      <= 8'd0;
      cycles_reg      <= 32'd0;
      valid_count_reg <= 32'd0;
    end else if (start_accept) begin
      passes_reg      <= 8'd0;
      cycles_reg      <= 32'd1;
      valid_count_reg <= 32'd0;
    end else if (state_reg != ST_IDLE && !kill) begin
      if (cycles_reg != 32'hffff_ffff) cycles_reg <= cycles_reg + 32'd1;
      if (state_reg == ST_WRITE && last_step) passes_reg <= passes_reg + 8'd1;
      if (state_reg == ST_SETTLE) valid_count_reg <= {16'd0, term_count};
    end
  end

  // datapath
  wire term_valid;
  wire term_last;
  wire [8*SW-1:0] win_zn;
  wire [8*7*`HDFE_NE_POW_W-1:0] win_pow;
  wire [31:0] win_u;
  wire slot_valid;
  wire slot_last;
  wire [(NUM_COEF+1)*SW-1:0] slots;
  wire [ACC_W-1:0] head_re;
  wire [ACC_W-1:0] head_im;
  wire shift = (state_reg == ST_WRITE);

  // the lanes register their own copy of the write state
  wire settle_done = (state_reg == ST_SETTLE) && !fill_active;
  wire write_more = (state_reg == ST_WRITE) && !last_step;
  wire shift_next = rst_n && !kill && (settle_done || write_more);

  hdfe_ne_front u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill       (kill),
      .pass_start (pass_req_reg),
      .norm_shift (norm_shift_reg),
      .power_shift(power_shift_reg),
      .in_valid   (str_valid),
      .in_last    (str_last),
      .in_z       (str_z),
      .in_u       (str_u),
      .term_valid (term_valid),
      .term_last  (term_last),
      .term_count (term_count),
      .win_zn     (win_zn),
      .win_pow    (win_pow),
      .win_u      (win_u)
  );

  hdfe_ne_basis #(
      .NUM_COEF(NUM_COEF)
  ) u_basis (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill      (kill),
      .coef_sel  (coef_sel_reg),
      .term_valid(term_valid),
      .term_last (term_last),
      .win_zn    (win_zn),
      .win_pow   (win_pow),
      .win_u     (win_u),
      .slot_valid(slot_valid),
      .slot_last (slot_last),
      .slots     (slots)
  );

  hdfe_ne_grid #(
      .NUM_COEF (NUM_COEF),
      .NUM_LANES(NUM_LANES),
      .TILE     (TILE)
  ) u_grid (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill      (kill),
      .clear     (start_accept || !rst_n),
      .pass_index(pass_reg),
      .slot_valid(slot_valid),
      .slot_last (slot_last),
      .slots     (slots),
      .shift_next(shift_next),
      .acc_last  (acc_last),
      .head_re   (head_re),
      .head_im   (head_im)
  );

  // entry of each write-back step
  reg tri_reg;
  reg [BLK_W-1:0] blk_a_reg;
  reg [BLK_W-1:0] blk_b_reg;
  reg [BLK_W-1:0] sub_a_reg;
  reg [BLK_W-1:0] sub_b_reg;
  reg [9:0] emitted_reg;

  wire gram_step = (step_reg < STEP_CROSS);
  wire gram_used = (emitted_reg < ENTRY_COUNT);
  wire [BLK_W-1:0] col_block = tri_reg ? blk_a_reg : blk_b_reg;
  wire [IDX_W-1:0] row_index = blk_a_reg * TILE[BLK_W:0] + {{(IDX_W - BLK_W) {1'b0}}, sub_a_reg};
  wire [IDX_W-1:0] col_index = col_block * TILE[BLK_W:0] + {{(IDX_W - BLK_W) {1'b0}}, sub_b_reg};
  wire [STEP_W-1:0] cross_step = step_reg - STEP_CROSS;
  wire [IDX_W:0] cross_index = {pass_reg, 2'b00} + cross_step;

  always @(posedge clk) begin
    if (!rst_n || start_accept) begin
      tri_reg     <= (BLOCKS < 2);
      blk_a_reg   <= {BLK_W{1'b0}};
      blk_b_reg   <= (BLOCKS < 2) ? {BLK_W{1'b0}} : {{(BLK_W - 1) {1'b0}}, 1'b1};
      sub_a_reg   <= {BLK_W{1'b0}};
      sub_b_reg   <= {BLK_W{1'b0}};
      emitted_reg <= 10'd0;
    end else if (shift && gram_step && gram_used) begin
      emitted_reg <= emitted_reg + 10'd1;
      if (!tri_reg) begin
        sub_b_reg <= sub_b_reg + 1'b1;
        if (sub_b_reg == SUB_LAST) begin
          sub_b_reg <= {BLK_W{1'b0}};
          sub_a_reg <= sub_a_reg + 1'b1;
          if (sub_a_reg == SUB_LAST) begin
            sub_a_reg <= {BLK_W{1'b0}};
            blk_b_reg <= blk_b_reg + 1'b1;
            if (blk_b_reg == BLK_LAST) begin
              blk_a_reg <= blk_a_reg + 1'b1;
              blk_b_reg <= blk_a_reg + 2'd2;
              if (blk_a_reg == BLK_ROW_LAST) begin
                tri_reg   <= 1'b1;
                blk_a_reg <= {BLK_W{1'b0}};
                blk_b_reg <= {BLK_W{1'b0}};
              end
            end
          end
        end
      end else begin
        sub_a_reg <= sub_a_reg + 1'b1;
        if (sub_a_reg == sub_b_reg) begin
          sub_a_reg <= {BLK_W{1'b0}};
          sub_b_reg <= sub_b_reg + 1'b1;
          if (sub_b_reg == SUB_LAST) begin
            sub_b_reg <= {BLK_W{1'b0}};
            blk_a_reg <= blk_a_reg + 1'b1;
          end
        end
      end
    end
  end

  // step capture
  reg step_used_reg;
  reg step_gram_reg;
  reg step_norm_reg;
  reg [IDX_W-1:0] step_row_reg;
  reg [IDX_W-1:0] step_col_reg;
  reg [ACC_W-1:0] step_re_reg;
  reg [ACC_W-1:0] step_im_reg;

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      step_used_reg <= 1'b0;
    end else begin
      step_used_reg <= shift && (gram_step ? gram_used : (cross_index <= CROSS_LAST));
    end
  end

  always @(posedge clk) begin
    step_gram_reg <= gram_step;
    step_norm_reg <= !gram_step && (cross_index == CROSS_LAST);
    step_row_reg <= gram_step ? row_index : cross_index[IDX_W-1:0];
    step_col_reg <= col_index;
    step_re_reg <= head_re;
    step_im_reg   <= (!gram_step && (cross_index == CROSS_LAST)) ? {{(ACC_W - 16) {1'b0}}, term_count} : head_im;
  end

  // address and exponents
  wire [EXP_W-1:0] row_exp = col_exp_reg[step_row_reg*EXP_W+:EXP_W];
  wire [EXP_W-1:0] col_exp_pick = col_exp_reg[step_col_reg*EXP_W+:EXP_W];
  wire [IDX_W:0] col_next = {1'b0, step_col_reg} + 1'b1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*IDX_W:0] col_product = step_col_reg * col_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9:0] col_base = col_product[10:1];
  wire [EXP_W-1:0] frac_exp = FRAC_EXP;

  reg addr_used_reg;
  reg addr_norm_reg;
  reg [9:0] addr_reg;
  reg [EXP_W-1:0] exp_re_reg;
  reg [EXP_W-1:0] exp_im_reg;
  reg [ACC_W-1:0] addr_re_reg;
  reg [ACC_W-1:0] addr_im_reg;

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      addr_used_reg <= 1'b0;
    end else begin
      addr_used_reg <= step_used_reg;
    end
  end

  always @(posedge clk) begin
    addr_re_reg   <= step_re_reg;
    addr_im_reg   <= step_im_reg;
    addr_norm_reg <= step_norm_reg;
    if (step_gram_reg) begin
      addr_reg   <= col_base + {4'd0, step_row_reg};
      exp_re_reg <= row_exp + col_exp_pick - frac_exp;
      exp_im_reg <= row_exp + col_exp_pick - frac_exp;
    end else if (step_norm_reg) begin
      addr_reg   <= NORM_ADDR;
      exp_re_reg <= {EXP_W{1'b0}} - frac_exp;
      exp_im_reg <= {EXP_W{1'b0}};
    end else begin
      addr_reg   <= ENTRY_COUNT + {4'd0, step_row_reg};
      exp_re_reg <= row_exp - frac_exp;
      exp_im_reg <= row_exp - frac_exp;
    end
  end

  // rounding to matrix words, FP32 for the energy and the term count
  wire [`HDFE_MAT_ENTRY_W-1:0] block_word;
  wire [FP_W-1:0] fp_re;
  wire [FP_W-1:0] fp_im;
  reg [CONV_LAT-1:0] conv_used_reg;
  reg [CONV_LAT-1:0] conv_norm_reg;
  reg [9:0] conv_addr_reg[0:CONV_LAT-1];

  hdfe_ne_mat_word u_word (
      .clk     (clk),
      .value_re(addr_re_reg),
      .value_im(addr_im_reg),
      .exponent(exp_re_reg),
      .word    (block_word)
  );

  hdfe_ne_fp32 u_fp_re (
      .clk     (clk),
      .value   (addr_re_reg),
      .exponent(exp_re_reg),
      .result  (fp_re)
  );

  hdfe_ne_fp32 u_fp_im (
      .clk     (clk),
      .value   (addr_im_reg),
      .exponent(exp_im_reg),
      .result  (fp_im)
  );

  integer stage;

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      conv_used_reg <= {CONV_LAT{1'b0}};
    end else begin
      conv_used_reg <= {conv_used_reg[CONV_LAT-2:0], addr_used_reg};
    end
  end

  always @(posedge clk) begin
    conv_norm_reg    <= {conv_norm_reg[CONV_LAT-2:0], addr_norm_reg};
    conv_addr_reg[0] <= addr_reg;
    for (stage = 1; stage < CONV_LAT; stage = stage + 1) begin
      conv_addr_reg[stage] <= conv_addr_reg[stage-1];
    end
  end

  // unused entries are cleared while pass 0 streams
  reg fill_reg;
  reg [9:0] fill_addr_reg;

  wire conv_write = conv_used_reg[CONV_LAT-1];

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      fill_reg      <= 1'b0;
      fill_addr_reg <= 10'd0;
    end else if (start_accept) begin
      fill_reg      <= (FILL_FIRST <= FILL_LAST);
      fill_addr_reg <= FILL_FIRST[9:0];
    end else if (fill_reg && !conv_write) begin
      fill_addr_reg <= fill_addr_reg + 10'd1;
      if (fill_addr_reg == FILL_LAST[9:0]) fill_reg <= 1'b0;
    end
  end

  assign fill_active = fill_reg;

  // write port
  reg mat_we_reg;
  reg [9:0] mat_waddr_reg;
  reg [`HDFE_MAT_ENTRY_W-1:0] mat_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      mat_we_reg <= 1'b0;
    end else begin
      mat_we_reg <= conv_write || fill_reg;
    end
  end

  always @(posedge clk) begin
    if (conv_write) begin
      mat_waddr_reg <= conv_addr_reg[CONV_LAT-1];
      mat_wdata_reg <= conv_norm_reg[CONV_LAT-1] ? {fp_im, fp_re} : block_word;
    end else begin
      mat_waddr_reg <= fill_addr_reg;
      mat_wdata_reg <= {`HDFE_MAT_ENTRY_W{1'b0}};
    end
  end

  assign done        = done_reg;
  assign pass_req    = pass_req_reg;
  assign mat_we      = mat_we_reg;
  assign mat_waddr   = {1'b0, mat_waddr_reg};
  assign mat_wdata   = mat_wdata_reg;
  assign passes      = passes_reg;
  assign cycles      = cycles_reg;
  assign valid_count = valid_count_reg;

endmodule
