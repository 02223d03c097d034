`include "hdfe_defs.vh"

module hdfe_cfr_stage #(
    parameter STAGE = 0
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        hw_rst_n,
    input  wire                        adv,
    input  wire [     `HDFE_GRP_W-1:0] act_grp,
    input  wire                        tok_busy,
    input  wire [    `HDFE_CPLX_W-1:0] s_data,
    input  wire [      `HDFE_SB_W-1:0] s_sb,
    output wire [    `HDFE_CPLX_W-1:0] m_data,
    output wire [      `HDFE_SB_W-1:0] m_sb,
    input  wire                        s_pulse_req_valid,
    output wire                        s_pulse_req_ready,
    input  wire                        s_pulse_req_write,
    input  wire [                 6:0] s_pulse_req_addr,
    input  wire [`HDFE_AXI_DATA_W-1:0] s_pulse_req_wdata,
    input  wire [                 3:0] s_pulse_req_wen,
    output wire                        s_pulse_rsp_valid,
    output wire [`HDFE_AXI_DATA_W-1:0] s_pulse_rsp_rdata,
    output wire                        s_pulse_rsp_err,
    output wire [`HDFE_APB_DATA_W-1:0] miss_count
);

  localparam GENS = `HDFE_CFR_GENS;
  localparam SW = `HDFE_SAMPLE_W;
  localparam CW = `HDFE_CPLX_W;
  localparam HW = `HDFE_CFR_HALF_W;
  localparam SIDE_W = HW + 1 + SW + CW;
  localparam CTRL_WORD = (STAGE == 0) ? `HDFE_GRP_CFR1_CTRL : `HDFE_GRP_CFR2_CTRL;
  localparam LATENCY = 192;
  localparam COUNT_W = `HDFE_APB_DATA_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam signed [20:0] SAMPLE_MAX = 21'sd32767;
  localparam signed [20:0] SAMPLE_MIN = -21'sd32768;

  wire                      work_bank;
  wire                      act_bank;

  wire                      det_peak;
  wire        [     CW-1:0] det_data;
  wire        [       31:0] det_power;
  wire        [     SW-1:0] det_thresh;
  wire                      det_bank;
  wire        [     HW-1:0] det_half;

  wire                      root_peak;
  wire        [       15:0] root_y;
  wire        [        3:0] root_shift;
  wire        [ SIDE_W-1:0] root_side;

  wire                      peak;
  wire        [     CW-1:0] excess;
  wire                      peak_bank;
  wire        [        7:0] peak_first;
  wire        [        7:0] peak_last;

  reg         [   GENS-1:0] alloc;
  wire                      miss;
  wire        [   GENS-1:0] gen_busy;
  wire        [   GENS-1:0] gen_bank;
  wire        [   GENS-1:0] gen_fetch_req;
  wire        [ 5*GENS-1:0] gen_fetch_word;
  wire        [   GENS-1:0] fetch_grant;
  wire        [   GENS-1:0] fill_valid;
  wire        [      255:0] fill_data;
  wire        [18*GENS-1:0] corr_i;
  wire        [18*GENS-1:0] corr_q;

  wire        [     CW-1:0] line_data;
  wire                      line_live;

  reg signed  [       19:0] sum_a_i_reg;
  reg signed  [       19:0] sum_b_i_reg;
  reg signed  [       19:0] sum_a_q_reg;
  reg signed  [       19:0] sum_b_q_reg;
  reg signed  [       19:0] sum_a_i_next;
  reg signed  [       19:0] sum_b_i_next;
  reg signed  [       19:0] sum_a_q_next;
  reg signed  [       19:0] sum_b_q_next;
  reg         [     CW-1:0] out_reg;
  reg         [COUNT_W-1:0] miss_reg;

  wire signed [       20:0] total_i;
  wire signed [       20:0] total_q;
  wire signed [       20:0] diff_i;
  wire signed [       20:0] diff_q;
  wire        [     SW-1:0] y_i;
  wire        [     SW-1:0] y_q;

  integer                   g;

  assign act_bank = act_grp[32*CTRL_WORD+`HDFE_CFR_BANK_BIT];

  // detection, reciprocal square root and excess
  hdfe_cfr_detect #(
      .STAGE(STAGE)
  ) u_detect (
      .clk      (clk),
      .rst_n    (rst_n),
      .hw_rst_n (hw_rst_n),
      .adv      (adv),
      .act_grp  (act_grp),
      .s_data   (s_data),
      .s_sb     (s_sb),
      .work_bank(work_bank),
      .m_peak   (det_peak),
      .m_data   (det_data),
      .m_power  (det_power),
      .m_thresh (det_thresh),
      .m_bank   (det_bank),
      .m_half   (det_half)
  );

  hdfe_cfr_rsqrt #(
      .SIDE_W(SIDE_W)
  ) u_rsqrt (
      .clk    (clk),
      .rst_n  (rst_n),
      .adv    (adv),
      .s_peak (det_peak),
      .s_power(det_power),
      .s_side ({det_half, det_bank, det_thresh, det_data}),
      .m_peak (root_peak),
      .m_y    (root_y),
      .m_shift(root_shift),
      .m_side (root_side)
  );

  hdfe_cfr_excess u_excess (
      .clk     (clk),
      .rst_n   (rst_n),
      .adv     (adv),
      .s_peak  (root_peak),
      .s_y     (root_y),
      .s_shift (root_shift),
      .s_thresh(root_side[CW+:SW]),
      .s_data  (root_side[CW-1:0]),
      .s_bank  (root_side[CW+SW]),
      .s_half  (root_side[SIDE_W-1-:HW]),
      .m_peak  (peak),
      .m_excess(excess),
      .m_bank  (peak_bank),
      .m_first (peak_first),
      .m_last  (peak_last)
  );

  // lowest free generator
  always @(*) begin
    alloc = {GENS{1'b0}};
    for (g = GENS - 1; g >= 0; g = g - 1) begin
      if (!gen_busy[g]) begin
        alloc = {{(GENS - 1) {1'b0}}, 1'b1} << g;
      end
    end
    if (!(adv && peak)) begin
      alloc = {GENS{1'b0}};
    end
  end

  // adv can still be high in the first cycle of a path reset, and the
  // peak it would allocate is dropped, not missed
  assign miss = rst_n & adv & peak & (&gen_busy);

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      miss_reg <= {COUNT_W{1'b0}};
    end else if (miss && miss_reg != COUNT_MAX) begin
      miss_reg <= miss_reg + 1'b1;
    end
  end

  // pulse generators
  genvar gi;
  generate
    for (gi = 0; gi < GENS; gi = gi + 1) begin : gen_pulse
      hdfe_cfr_gen u_gen (
          .clk        (clk),
          .rst_n      (rst_n),
          .adv        (adv),
          .s_alloc    (alloc[gi]),
          .s_excess   (excess),
          .s_bank     (peak_bank),
          .s_first    (peak_first),
          .s_last     (peak_last),
          .fetch_grant(fetch_grant[gi]),
          .fill_valid (fill_valid[gi]),
          .fill_data  (fill_data),
          .busy       (gen_busy[gi]),
          .bank       (gen_bank[gi]),
          .fetch_req  (gen_fetch_req[gi]),
          .fetch_word (gen_fetch_word[5*gi+:5]),
          .m_corr_i   (corr_i[18*gi+:18]),
          .m_corr_q   (corr_q[18*gi+:18])
      );
    end
  endgenerate

  hdfe_cfr_pulse_mem u_pulse_mem (
      .clk              (clk),
      .rst_n            (rst_n),
      .hw_rst_n         (hw_rst_n),
      .tok_busy         (tok_busy),
      .act_bank         (act_bank),
      .work_bank        (work_bank),
      .gen_busy         (gen_busy),
      .gen_bank         (gen_bank),
      .gen_fetch_req    (gen_fetch_req),
      .gen_fetch_word   (gen_fetch_word),
      .fetch_grant      (fetch_grant),
      .fill_valid       (fill_valid),
      .fill_data        (fill_data),
      .s_pulse_req_valid(s_pulse_req_valid),
      .s_pulse_req_ready(s_pulse_req_ready),
      .s_pulse_req_write(s_pulse_req_write),
      .s_pulse_req_addr (s_pulse_req_addr),
      .s_pulse_req_wdata(s_pulse_req_wdata),
      .s_pulse_req_wen  (s_pulse_req_wen),
      .s_pulse_rsp_valid(s_pulse_rsp_valid),
      .s_pulse_rsp_rdata(s_pulse_rsp_rdata),
      .s_pulse_rsp_err  (s_pulse_rsp_err)
  );

  // main path delay line
  hdfe_cfr_delay #(
      .DELAY(LATENCY)
  ) u_delay (
      .clk   (clk),
      .rst_n (rst_n),
      .adv   (adv),
      .s_data(s_data),
      .s_sb  (s_sb),
      .m_data(line_data),
      .m_sb  (m_sb),
      .m_live(line_live)
  );

  // sum of the generators, two levels per register stage
  function signed [19:0] widen;
    input [17:0] value;
    begin
      widen = {{2{value[17]}}, value};
    end
  endfunction

  always @(*) begin
    sum_a_i_next = (widen(corr_i[0+:18]) + widen(corr_i[18+:18])) +
        (widen(corr_i[36+:18]) + widen(corr_i[54+:18]));
    sum_b_i_next = (widen(corr_i[72+:18]) + widen(corr_i[90+:18])) +
        (widen(corr_i[108+:18]) + widen(corr_i[126+:18]));
    sum_a_q_next = (widen(corr_q[0+:18]) + widen(corr_q[18+:18])) +
        (widen(corr_q[36+:18]) + widen(corr_q[54+:18]));
    sum_b_q_next = (widen(corr_q[72+:18]) + widen(corr_q[90+:18])) +
        (widen(corr_q[108+:18]) + widen(corr_q[126+:18]));
  end

  always @(posedge clk) begin
    if (adv) begin
      sum_a_i_reg <= sum_a_i_next;
      sum_b_i_reg <= sum_b_i_next;
      sum_a_q_reg <= sum_a_q_next;
      sum_b_q_reg <= sum_b_q_next;
    end
  end

  // subtraction with saturation
  assign total_i = {sum_a_i_reg[19], sum_a_i_reg} + {sum_b_i_reg[19], sum_b_i_reg};
  assign total_q = {sum_a_q_reg[19], sum_a_q_reg} + {sum_b_q_reg[19], sum_b_q_reg};
  assign diff_i = {{5{line_data[SW-1]}}, line_data[SW-1:0]} - total_i;
  assign diff_q = {{5{line_data[CW-1]}}, line_data[CW-1:SW]} - total_q;
  assign y_i = (diff_i > SAMPLE_MAX) ? 16'h7fff : (diff_i < SAMPLE_MIN) ? 16'h8000 : diff_i[SW-1:0];
  assign y_q = (diff_q > SAMPLE_MAX) ? 16'h7fff : (diff_q < SAMPLE_MIN) ? 16'h8000 : diff_q[SW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_reg <= {CW{1'b0}};
    end else if (adv) begin
      out_reg <= line_live ? {y_q, y_i} : {CW{1'b0}};
    end
  end

  assign m_data = out_reg;
  assign miss_count = miss_reg;

endmodule
