`include "hdfe_defs.vh"

module hdfe_lut_builder_pow (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         abort,
    input  wire                         start,
    input  wire [`HDFE_DPD_SCALE_W-1:0] scale,
    output wire                         done,
    input  wire                         rd_en,
    input  wire [                  2:0] rd_power,
    input  wire [                  5:0] rd_entry,
    output wire [       `HDFE_FP_W-1:0] rd_data
);

  localparam FP_W = `HDFE_FP_W;
  localparam SCALE_W = `HDFE_DPD_SCALE_W;
  localparam LAT = `HDFE_FP_MUL_LAT;
  localparam SLOT_W = 2;
  localparam GROUPS = `HDFE_LUT_ENTRIES / LAT;
  localparam QUO_W = 26;
  localparam REM_W = SCALE_W + 1;
  localparam [4:0] QUO_LAST = QUO_W - 1;
  localparam integer ROUND_TOP = `HDFE_LUT_POWERS - 2;
  localparam integer GROUP_TOP = GROUPS - 1;
  localparam [2:0] ROUND_LAST = ROUND_TOP[2:0];
  localparam [3:0] GROUP_LAST = GROUP_TOP[3:0];
  localparam [FP_W-1:0] ONE = 32'h3f80_0000;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DIVIDE = 3'd1;
  localparam [2:0] ST_ROUND = 3'd2;
  localparam [2:0] ST_FILL = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;

  reg [2:0] state_reg;

  // scale normalized to bit 15, a scale of zero taken as one
  reg [SCALE_W-1:0] norm;
  reg [3:0] lead;
  integer bit_index;

  always @* begin
    lead = 4'd0;
    for (bit_index = 0; bit_index < SCALE_W; bit_index = bit_index + 1) begin
      if (scale[bit_index]) lead = bit_index[3:0];
    end
    norm = (scale == {SCALE_W{1'b0}}) ? {1'b1, {(SCALE_W - 1) {1'b0}}} : scale << (4'd15 - lead);
  end

  // 2^40 / norm, one quotient bit a cycle
  reg [SCALE_W-1:0] divisor_reg;
  reg [3:0] lead_reg;
  reg [REM_W-1:0] rem_reg;
  reg [QUO_W-1:0] quo_reg;
  reg [4:0] count_reg;
  reg [FP_W-1:0] q_reg;

  wire fits = rem_reg >= {1'b0, divisor_reg};
  wire [REM_W-1:0] rem_less = fits ? rem_reg - {1'b0, divisor_reg} : rem_reg;

  // q = 256 / scale rounded to nearest even
  wire exact_power = quo_reg[QUO_W-1];
  wire [23:0] mant = quo_reg[24:1];
  wire guard = quo_reg[0];
  wire sticky = rem_reg != {REM_W{1'b0}};
  wire round_up = guard & (sticky | mant[0]);
  wire [24:0] mant_rounded = {1'b0, mant} + {24'd0, round_up};
  wire [7:0] exp_base = 8'd134 - {4'd0, lead_reg};
  wire [7:0] exp_rounded = exp_base + {7'd0, mant_rounded[24]};
  wire [FP_W-1:0] q_value = exact_power ? {1'b0, exp_base + 8'd1, 23'd0} :
      {1'b0, exp_rounded, mant_rounded[22:0]};

  // Power fill. Each product is fed straight back as the next operand, so a
  // group holds exactly as many entries as the multiplier has stages.
  reg [SLOT_W-1:0] slot_reg;
  reg [2:0] round_reg;
  reg [3:0] group_reg;

  wire [5:0] issue_entry = {group_reg, slot_reg};
  wire issue = state_reg == ST_FILL;
  wire first_round = round_reg == 3'd0;

  wire mul_valid;
  wire [FP_W-1:0] product;
  reg [FP_W-1:0] radius_line[0:LAT-1];
  reg [FP_W-1:0] even_line[0:LAT-1];
  reg meta_valid[0:LAT-1];
  reg [2:0] meta_power[0:LAT-1];
  reg [5:0] meta_entry[0:LAT-1];

  wire out_valid = meta_valid[LAT-1] & mul_valid;
  wire [2:0] out_power = meta_power[LAT-1];
  wire [5:0] out_entry = meta_entry[LAT-1];
  wire out_radius = out_valid & (out_power == 3'd1);

  // entry number as FP32, exact
  reg [FP_W-1:0] entry_value;
  reg [2:0] entry_lead;

  always @* begin
    entry_lead = 3'd0;
    for (bit_index = 0; bit_index < 6; bit_index = bit_index + 1) begin
      if (issue_entry[bit_index]) entry_lead = bit_index[2:0];
    end
    if (issue_entry == 6'd0) begin
      entry_value = {FP_W{1'b0}};
    end else begin
      entry_value = {1'b0, 8'd127 + {5'd0, entry_lead}, 23'd0};
      entry_value[22:17] = issue_entry << (3'd6 - entry_lead);
    end
  end

  wire [FP_W-1:0] mul_a = first_round ? entry_value : product;
  wire [FP_W-1:0] mul_b = first_round ? q_reg : (round_reg == 3'd1) ? product : radius_line[LAT-1];

  hdfe_fp_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .a        (mul_a),
      .b        (mul_b),
      .out_valid(mul_valid),
      .product  (product)
  );

  integer stage;

  always @(posedge clk) begin
    radius_line[0] <= out_radius ? product : radius_line[LAT-1];
    even_line[0]   <= product;
    meta_power[0]  <= round_reg + 3'd1;
    meta_entry[0]  <= issue_entry;
    for (stage = 1; stage < LAT; stage = stage + 1) begin
      radius_line[stage] <= radius_line[stage-1];
      even_line[stage]   <= even_line[stage-1];
      meta_power[stage]  <= meta_power[stage-1];
      meta_entry[stage]  <= meta_entry[stage-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      for (stage = 0; stage < LAT; stage = stage + 1) begin
        meta_valid[stage] <= 1'b0;
      end
    end else begin
      meta_valid[0] <= issue;
      for (stage = 1; stage < LAT; stage = stage + 1) begin
        meta_valid[stage] <= meta_valid[stage-1];
      end
    end
  end

  // table: power pair p / 2 of entry j at ram p / 4, word {p / 2 mod 2, j}
  wire write_pair = out_valid & out_power[0];
  wire [6:0] write_addr = {out_power[1], out_entry};
  wire [63:0] write_word = out_radius ? {product, ONE} : {product, even_line[LAT-1]};
  wire [63:0] table_word[0:1];
  reg rd_half_reg;
  reg rd_ram_reg;

  genvar ram;
  generate
    for (ram = 0; ram < 2; ram = ram + 1) begin : g_table
      hdfe_ram_1r1w #(
          .WIDTH (64),
          .DEPTH (128),
          .ADDR_W(7)
      ) u_table (
          .clk    (clk),
          .rd_en  (rd_en & (rd_power[2] == ram)),
          .rd_addr({rd_power[1], rd_entry}),
          .rd_data(table_word[ram]),
          .wr_en  (write_pair & (out_power[2] == ram)),
          .wr_addr(write_addr),
          .wr_data(write_word)
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      rd_half_reg <= rd_power[0];
      rd_ram_reg  <= rd_power[2];
    end
  end

  wire [63:0] rd_word = table_word[rd_ram_reg];
  assign rd_data = rd_half_reg ? rd_word[63:32] : rd_word[31:0];

  // control
  reg done_reg;
  reg meta_busy;

  always @* begin
    meta_busy = 1'b0;
    for (stage = 0; stage < LAT; stage = stage + 1) begin
      meta_busy = meta_busy | meta_valid[stage];
    end
  end

  wire last_issue = (group_reg == GROUP_LAST) & (round_reg == ROUND_LAST) & (&slot_reg);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg <= ST_IDLE;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) state_reg <= ST_DIVIDE;
        end
        ST_DIVIDE: begin
          if (count_reg == QUO_LAST) state_reg <= ST_ROUND;
        end
        ST_ROUND: state_reg <= ST_FILL;
        ST_FILL: begin
          if (last_issue) state_reg <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (!meta_busy) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      divisor_reg <= norm;
      lead_reg    <= lead;
      rem_reg     <= {2'b01, {(REM_W - 2) {1'b0}}};
      quo_reg     <= {QUO_W{1'b0}};
      count_reg   <= 5'd0;
    end else if (state_reg == ST_DIVIDE) begin
      quo_reg   <= {quo_reg[QUO_W-2:0], fits};
      count_reg <= count_reg + 5'd1;
      rem_reg   <= (count_reg == QUO_LAST) ? rem_less : {rem_less[REM_W-2:0], 1'b0};
    end
    if (state_reg == ST_ROUND) q_reg <= q_value;
  end

  always @(posedge clk) begin
    if (state_reg == ST_ROUND) begin
      slot_reg  <= {SLOT_W{1'b0}};
      round_reg <= 3'd0;
      group_reg <= 4'd0;
    end else if (issue) begin
      slot_reg <= slot_reg + 1'b1;
      if (&slot_reg) begin
        if (round_reg == ROUND_LAST) begin
          round_reg <= 3'd0;
          group_reg <= group_reg + 4'd1;
        end else begin
          round_reg <= round_reg + 3'd1;
        end
      end
    end
  end

  assign done = done_reg;

  // the leading one of the rounded significand is implicit
  wire unused_ok = &{1'b0, mant_rounded[23]};

endmodule
