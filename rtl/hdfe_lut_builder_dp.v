`include "hdfe_defs.vh"

module hdfe_lut_builder_dp (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         abort,
    input  wire                         clear,
    input  wire                         iss_valid,
    input  wire [                  1:0] iss_kind,
    input  wire [                  5:0] iss_entry,
    input  wire                         iss_zero,
    input  wire [                  2:0] iss_power,
    input  wire [`HDFE_MAT_ENTRY_W-1:0] coef,
    input  wire [       `HDFE_MU_W-1:0] mu,
    output wire                         tab_rd_en,
    output wire [                  2:0] tab_rd_power,
    output wire [                  5:0] tab_rd_entry,
    input  wire [       `HDFE_FP_W-1:0] tab_rd_data,
    input  wire                         ext_rd_en,
    input  wire [                  3:0] ext_rd_addr,
    output wire [ `HDFE_AXI_DATA_W-1:0] buf_rd_data,
    input  wire                         ext_wr_en,
    input  wire [                  3:0] ext_wr_addr,
    input  wire [ `HDFE_AXI_DATA_W-1:0] ext_wr_data,
    output wire                         busy,
    output wire [                 31:0] sat_count
);

  localparam FP_W = `HDFE_FP_W;
  localparam SW = `HDFE_SAMPLE_W;
  localparam ENTRY_W = `HDFE_CPLX_W;
  localparam WORD_W = `HDFE_AXI_DATA_W;
  localparam MUL_LAT = `HDFE_FP_MUL_LAT;
  localparam ADD_LAT = `HDFE_FP_ADD_LAT;
  localparam FRAC = `HDFE_LUT_FRAC;

  // stages counted from the issue cycle
  localparam OP = 2;
  localparam ADDEND_RD = OP + MUL_LAT - 2;
  localparam ADD_IN = OP + MUL_LAT;
  localparam SUM = ADD_IN + ADD_LAT;
  localparam PACK = SUM + 3;
  localparam DEPTH = PACK;

  localparam [1:0] KIND_TERM = 2'd0;
  localparam [1:0] KIND_DIFF = 2'd1;
  localparam [1:0] KIND_BLEND = 2'd2;
  localparam [FP_W-1:0] MINUS_ONE = 32'hbf80_0000;
  localparam [SW-1:0] MOST = 16'h7fff;
  localparam [SW-1:0] LEAST = 16'h8000;

  // fixed point to FP32, value / 2^frac, exact
  function automatic [FP_W-1:0] to_fp;
    input [SW:0] value;
    input [7:0] frac;
    reg [SW:0] magnitude;
    reg [4:0] lead;
    reg [22:0] fraction;
    integer index;
    begin
      magnitude = value[SW] ? (~value + 1'b1) : value;
      lead = 5'd0;
      for (index = 0; index <= SW; index = index + 1) begin
        if (magnitude[index]) lead = index[4:0];
      end
      fraction = {6'd0, magnitude} << (5'd23 - lead);
      if (magnitude == {(SW + 1) {1'b0}}) to_fp = {FP_W{1'b0}};
      else to_fp = {value[SW], 8'd127 + {3'd0, lead} - frac, fraction};
    end
  endfunction

  // issue-side metadata
  reg                  meta_valid[1:DEPTH];
  reg     [       1:0] meta_kind [1:DEPTH];
  reg                  meta_zero [1:DEPTH];
  reg     [       5:0] meta_entry[1:DEPTH];
  reg     [2*FP_W-1:0] coef_reg;
  integer              stage;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      for (stage = 1; stage <= DEPTH; stage = stage + 1) begin
        meta_valid[stage] <= 1'b0;
      end
    end else begin
      meta_valid[1] <= iss_valid;
      for (stage = 2; stage <= DEPTH; stage = stage + 1) begin
        meta_valid[stage] <= meta_valid[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    meta_kind[1]  <= iss_kind;
    meta_zero[1]  <= iss_zero;
    meta_entry[1] <= iss_entry;
    for (stage = 2; stage <= DEPTH; stage = stage + 1) begin
      meta_kind[stage]  <= meta_kind[stage-1];
      meta_zero[stage]  <= meta_zero[stage-1];
      meta_entry[stage] <= meta_entry[stage-1];
    end
    if (iss_valid) coef_reg <= coef;
  end

  wire iss_term = iss_valid & (iss_kind == KIND_TERM);
  wire iss_diff = iss_valid & (iss_kind == KIND_DIFF);
  wire iss_blend = iss_valid & (iss_kind == KIND_BLEND);
  wire addend_acc = meta_valid[ADDEND_RD] & (meta_kind[ADDEND_RD] != KIND_BLEND) &
      ~meta_zero[ADDEND_RD];
  wire addend_live = meta_valid[ADDEND_RD] & (meta_kind[ADDEND_RD] == KIND_BLEND);

  // power table
  assign tab_rd_en    = iss_term;
  assign tab_rd_power = iss_power;
  assign tab_rd_entry = iss_entry;

  // accumulator, built values and then differences
  // Only the lower half is used. 128x64 is the one 1R1W macro shape, and it
  // is smaller than the 4,096 flops of a 64-word array.
  wire              acc_rd_en = iss_blend | addend_acc;
  wire [       5:0] acc_rd_entry = iss_blend ? iss_entry : meta_entry[ADDEND_RD];
  wire [2*FP_W-1:0] acc_rd_data;
  wire              sum_valid;
  wire [  FP_W-1:0] sum_re;
  wire [  FP_W-1:0] sum_im;
  wire              sum_store = meta_valid[SUM] & (meta_kind[SUM] != KIND_BLEND);

  hdfe_ram_1r1w #(
      .WIDTH (2 * FP_W),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_acc (
      .clk    (clk),
      .rd_en  (acc_rd_en),
      .rd_addr({1'b0, acc_rd_entry}),
      .rd_data(acc_rd_data),
      .wr_en  (sum_store & sum_valid),
      .wr_addr({1'b0, meta_entry[SUM]}),
      .wr_data({sum_im, sum_re})
  );

  // live entries, overwritten in place by the new entries
  wire buf_rd_en = iss_diff | addend_live | ext_rd_en;
  wire [3:0] buf_rd_addr = iss_diff ? iss_entry[5:2] :
      addend_live ? meta_entry[ADDEND_RD][5:2] : ext_rd_addr;
  wire pack_write;
  wire [WORD_W-1:0] pack_word;

  hdfe_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (`HDFE_LUT_TABLE_WORDS),
      .ADDR_W(4)
  ) u_buf (
      .clk    (clk),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data),
      .wr_en  (pack_write | ext_wr_en),
      .wr_addr(pack_write ? meta_entry[PACK][5:2] : ext_wr_addr),
      .wr_data(pack_write ? pack_word : ext_wr_data)
  );

  // live entry as FP32, for the difference at stage 1 and the blend at the addend stage
  wire [1:0] live_pick = (meta_valid[1] && meta_kind[1] == KIND_DIFF) ? meta_entry[1][1:0] :
      meta_entry[ADDEND_RD+1][1:0];
  wire [ENTRY_W-1:0] live_entry = buf_rd_data[live_pick*ENTRY_W+:ENTRY_W];
  wire [FP_W-1:0] live_re = to_fp({live_entry[SW-1], live_entry[SW-1:0]}, FRAC[7:0]);
  wire [FP_W-1:0] live_im = to_fp({live_entry[ENTRY_W-1], live_entry[ENTRY_W-1:SW]}, FRAC[7:0]);
  wire [FP_W-1:0] mu_fp = to_fp({1'b0, mu}, 8'd15);

  // operands
  reg [FP_W-1:0] mul_a_re_reg;
  reg [FP_W-1:0] mul_a_im_reg;
  reg [FP_W-1:0] mul_b_re_reg;
  reg [FP_W-1:0] mul_b_im_reg;
  reg [FP_W-1:0] addend_re_reg;
  reg [FP_W-1:0] addend_im_reg;

  always @(posedge clk) begin
    case (meta_kind[1])
      KIND_TERM: begin
        mul_a_re_reg <= coef_reg[FP_W-1:0];
        mul_a_im_reg <= coef_reg[2*FP_W-1:FP_W];
        mul_b_re_reg <= tab_rd_data;
        mul_b_im_reg <= tab_rd_data;
      end
      KIND_DIFF: begin
        mul_a_re_reg <= MINUS_ONE;
        mul_a_im_reg <= MINUS_ONE;
        mul_b_re_reg <= live_re;
        mul_b_im_reg <= live_im;
      end
      default: begin
        mul_a_re_reg <= mu_fp;
        mul_a_im_reg <= mu_fp;
        mul_b_re_reg <= acc_rd_data[FP_W-1:0];
        mul_b_im_reg <= acc_rd_data[2*FP_W-1:FP_W];
      end
    endcase
    if (meta_kind[ADDEND_RD+1] == KIND_BLEND) begin
      addend_re_reg <= live_re;
      addend_im_reg <= live_im;
    end else if (meta_zero[ADDEND_RD+1]) begin
      addend_re_reg <= {FP_W{1'b0}};
      addend_im_reg <= {FP_W{1'b0}};
    end else begin
      addend_re_reg <= acc_rd_data[FP_W-1:0];
      addend_im_reg <= acc_rd_data[2*FP_W-1:FP_W];
    end
  end

  // multiply and add, real and imaginary lanes
  wire product_re_valid;
  wire product_im_valid;
  wire sum_im_valid;
  wire [FP_W-1:0] product_re;
  wire [FP_W-1:0] product_im;

  hdfe_fp_mul u_mul_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_valid[OP]),
      .a        (mul_a_re_reg),
      .b        (mul_b_re_reg),
      .out_valid(product_re_valid),
      .product  (product_re)
  );

  hdfe_fp_mul u_mul_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_valid[OP]),
      .a        (mul_a_im_reg),
      .b        (mul_b_im_reg),
      .out_valid(product_im_valid),
      .product  (product_im)
  );

  hdfe_fp_add u_add_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_valid[ADD_IN] & product_re_valid),
      .a        (addend_re_reg),
      .b        (product_re),
      .out_valid(sum_valid),
      .sum      (sum_re)
  );

  hdfe_fp_add u_add_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_valid[ADD_IN] & product_im_valid),
      .a        (addend_im_reg),
      .b        (product_im),
      .out_valid(sum_im_valid),
      .sum      (sum_im)
  );

  // FP32 to the entry format: v * 2^14 to nearest, ties to even, clamped
  reg [FP_W-1:0] blend_value[0:1];
  reg conv_sign_next[0:1];
  reg [SW+2:0] conv_whole_next[0:1];
  reg conv_sticky_next[0:1];
  reg conv_sign_reg[0:1];
  reg conv_big_reg[0:1];
  reg [SW+2:0] conv_whole_reg[0:1];
  reg conv_sticky_reg[0:1];
  reg round_up[0:1];
  reg [SW+2:0] rounded[0:1];
  reg round_sign_reg[0:1];
  reg round_sat_reg[0:1];
  reg [SW+2:0] round_half_reg[0:1];
  reg [SW-1:0] entry_reg[0:1];
  reg entry_sat_reg[0:1];
  reg [7:0] exponent[0:1];
  reg [4:0] shift[0:1];
  reg [55:0] shifted[0:1];
  integer part;

  // magnitude times 2^15 as a whole part and a sticky bit
  always @* begin
    blend_value[0] = sum_re;
    blend_value[1] = sum_im;
    for (part = 0; part < 2; part = part + 1) begin
      exponent[part] = blend_value[part][30:23];
      // 135 - e is below 32 here, so five bits of 7 - e give it
      shift[part] = 5'd31;
      if (exponent[part] > 8'd104) shift[part] = 5'd7 - exponent[part][4:0];
      shifted[part] = {1'b1, blend_value[part][22:0], 32'd0} >> shift[part];
      conv_sign_next[part] = blend_value[part][31] &
          ~((exponent[part] == 8'hff) & (blend_value[part][22:0] != 23'd0));
      if (exponent[part] == 8'd0) begin
        conv_whole_next[part]  = {(SW + 3) {1'b0}};
        conv_sticky_next[part] = 1'b0;
      end else if (exponent[part] <= 8'd104) begin
        conv_whole_next[part]  = {(SW + 3) {1'b0}};
        conv_sticky_next[part] = 1'b1;
      end else begin
        conv_whole_next[part]  = shifted[part][SW+34:32];
        conv_sticky_next[part] = shifted[part][31:0] != 32'd0;
      end
      round_up[part] = conv_whole_reg[part][0] & (conv_sticky_reg[part] | conv_whole_reg[part][1]);
      rounded[part]  = {1'b0, conv_whole_reg[part][SW+2:1]} + {{(SW + 2) {1'b0}}, round_up[part]};
    end
  end

  always @(posedge clk) begin
    for (part = 0; part < 2; part = part + 1) begin
      conv_sign_reg[part] <= conv_sign_next[part];
      conv_big_reg[part] <= blend_value[part][30:23] >= 8'd130;
      conv_whole_reg[part] <= conv_whole_next[part];
      conv_sticky_reg[part] <= conv_sticky_next[part];

      // magnitude to nearest, ties to even
      round_sign_reg[part] <= conv_sign_reg[part];
      round_half_reg[part] <= rounded[part];
      round_sat_reg[part] <= conv_big_reg[part] |
          (conv_sign_reg[part] ? (rounded[part] > {3'd0, LEAST}) : (rounded[part] > {3'd0, MOST}));

      // clamp and sign
      if (round_sat_reg[part]) entry_reg[part] <= round_sign_reg[part] ? LEAST : MOST;
      else if (round_sign_reg[part]) entry_reg[part] <= ~round_half_reg[part][SW-1:0] + 1'b1;
      else entry_reg[part] <= round_half_reg[part][SW-1:0];
      entry_sat_reg[part] <= round_sat_reg[part];
    end
  end

  // four new entries a buffer word
  reg [3*ENTRY_W-1:0] pack_reg;
  wire [ENTRY_W-1:0] new_entry = {entry_reg[1], entry_reg[0]};
  wire pack_take = meta_valid[PACK] & (meta_kind[PACK] == KIND_BLEND);

  assign pack_write = pack_take & (&meta_entry[PACK][1:0]);
  assign pack_word  = {new_entry, pack_reg};

  always @(posedge clk) begin
    if (pack_take) pack_reg <= {new_entry, pack_reg[3*ENTRY_W-1:ENTRY_W]};
  end

  // saturated entries
  reg [31:0] sat_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sat_reg <= 32'd0;
    end else if (pack_take && (entry_sat_reg[0] || entry_sat_reg[1])) begin
      sat_reg <= sat_reg + 32'd1;
    end
  end

  reg busy_any;

  always @* begin
    busy_any = 1'b0;
    for (stage = 1; stage <= DEPTH; stage = stage + 1) begin
      busy_any = busy_any | meta_valid[stage];
    end
  end

  assign busy      = busy_any;
  assign sat_count = sat_reg;

  // the lanes run in step, so one valid serves both
  wire unused_ok = &{1'b0, sum_im_valid};

endmodule
