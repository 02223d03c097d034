`include "hdfe_defs.vh"

module hdfe_solver_prep #(
    parameter NUM_COEF = 40,
    parameter IDX_W    = 6,
    parameter WADDR_W  = 10
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            abort,
    input  wire                            start,
    input  wire [          `HDFE_FP_W-1:0] delta,
    input  wire [          `HDFE_FP_W-1:0] pivot,
    input  wire [          `HDFE_FP_W-1:0] min_energy,
    input  wire [                    15:0] min_valid,
    output wire                            refuse,
    output wire [`HDFE_SOLVE_REASON_W-1:0] refuse_code,
    input  wire                            load_start,
    input  wire                            load_pass,
    output wire                            load_end,
    output wire                            busy,
    output wire                            mat_re,
    output wire [    `HDFE_MAT_ADDR_W-1:0] mat_raddr,
    input  wire [   `HDFE_MAT_ENTRY_W-1:0] mat_rdata,
    output wire [   `HDFE_MAT_ENTRY_W-1:0] load_data,
    output wire                            iss_valid,
    output wire [             WADDR_W-1:0] iss_waddr,
    output wire                            iss_diag,
    output wire                            iss_check,
    output wire [          `HDFE_FP_W-1:0] mu,
    output wire [          `HDFE_FP_W-1:0] eps,
    input  wire [               IDX_W-1:0] thresh_index,
    output wire [          `HDFE_FP_W-1:0] thresh
);

  localparam K = NUM_COEF;
  localparam FP_W = `HDFE_FP_W;
  localparam ENTRY_W = `HDFE_MAT_ENTRY_W;
  localparam MADDR_W = `HDFE_MAT_ADDR_W;
  localparam GRAM_N = K * (K + 1) / 2;
  localparam INFO_N = GRAM_N + K;
  localparam LAST_N = K - 1;
  localparam [MADDR_W-1:0] CROSS_ADDR = GRAM_N[MADDR_W-1:0];
  localparam [MADDR_W-1:0] INFO_ADDR = INFO_N[MADDR_W-1:0];
  localparam [IDX_W-1:0] LAST_IDX = LAST_N[IDX_W-1:0];
  localparam [IDX_W-1:0] K_IDX = K[IDX_W-1:0];
  localparam [FP_W-1:0] INV_K = recip_bits(K);
  localparam [FP_W-1:0] QUIET_NAN = 32'h7fc00000;

  // 1 / n rounded to FP32, for 1 < n < 128
  function [FP_W-1:0] recip_bits;
    input integer n;
    integer e;
    integer q;
    begin
      e = 0;
      for (q = 1; q < 8; q = q + 1) begin
        if ((1 << q) <= n) begin
          e = q;
        end
      end
      q = ((1 << (24 + e)) + n / 2) / n;
      if (q == (1 << 24)) begin
        recip_bits = {1'b0, 8'd127 - e[7:0], 23'd0};
      end else begin
        recip_bits = {1'b0, 8'd126 - e[7:0], q[22:0]};
      end
    end
  endfunction

  // FP32 order, false where either value is NaN
  function fp_less;
    input [FP_W-1:0] x;
    input [FP_W-1:0] y;
    reg [FP_W-1:0] x_key;
    reg [FP_W-1:0] y_key;
    reg            x_nan;
    reg            y_nan;
    begin
      x_key   = x[FP_W-1] ? -{1'b0, x[FP_W-2:0]} : {1'b0, x[FP_W-2:0]};
      y_key   = y[FP_W-1] ? -{1'b0, y[FP_W-2:0]} : {1'b0, y[FP_W-2:0]};
      x_nan   = (&x[FP_W-2:FP_W-9]) && (|x[FP_W-10:0]);
      y_nan   = (&y[FP_W-2:FP_W-9]) && (|y[FP_W-10:0]);
      fp_less = !x_nan && !y_nan && ($signed(x_key) < $signed(y_key));
    end
  endfunction

  // x / 8 by the rules of the FP32 units
  function [FP_W-1:0] eighth;
    input [FP_W-1:0] x;
    begin
      if (x[30:23] == 8'hff) begin
        eighth = (x[22:0] != 23'd0) ? QUIET_NAN : x;
      end else if (x[30:23] <= 8'd3) begin
        eighth = {x[FP_W-1], {(FP_W - 1) {1'b0}}};
      end else begin
        eighth = {x[FP_W-1], x[30:23] - 8'd3, x[22:0]};
      end
    end
  endfunction

  // matrix word fields
  localparam MANT_W = `HDFE_MAT_MANT_W;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam ROUND_W = MANT_W - FRAC_W - 1;
  localparam [9:0] EXP_ADJUST = `HDFE_MAT_EXP_OFFSET - 127;
  localparam [9:0] EXP_TOP = 10'd255;

  // one part of a Gram or cross word, m 2^(X - 153), rounded to FP32
  function [FP_W-1:0] part_to_fp;
    input [EXP_W-1:0] shared_exp;
    input [MANT_W-1:0] mantissa;
    reg sign;
    reg [MANT_W-1:0] magnitude;
    reg [MANT_W-1:0] normal;
    reg [4:0] lead;
    reg round_up;
    reg [FRAC_W+1:0] rounded;
    reg [9:0] biased;
    integer b;
    begin
      sign      = mantissa[MANT_W-1];
      magnitude = sign ? -mantissa : mantissa;
      lead      = 5'd0;
      for (b = 0; b < MANT_W; b = b + 1) begin
        if (magnitude[b]) begin
          lead = b[4:0];
        end
      end
      normal = magnitude << (MANT_W - 1 - lead);
      round_up = normal[ROUND_W-1] && (normal[ROUND_W] || (normal[ROUND_W-2:0] != {(ROUND_W - 1) {1'b0}}));
      rounded = {1'b0, normal[MANT_W-1:ROUND_W]} + {{(FRAC_W + 1) {1'b0}}, round_up};
      biased = {2'b00, shared_exp} + {5'd0, lead} + {9'd0, rounded[FRAC_W+1]} - EXP_ADJUST;
      if (magnitude == {MANT_W{1'b0}} || biased[9] || biased == 10'd0) begin
        part_to_fp = {sign, {(FP_W - 1) {1'b0}}};
      end else if (biased >= EXP_TOP) begin
        part_to_fp = {sign, {EXP_W{1'b1}}, {FRAC_W{1'b0}}};
      end else begin
        part_to_fp = {sign, biased[EXP_W-1:0], rounded[FRAC_W-1:0]};
      end
    end
  endfunction

  // exact FP32 value of a 16-bit count, the leading one implied
  /* verilator lint_off UNUSEDSIGNAL */
  function [FP_W-1:0] count_to_fp;
    input [15:0] count;
    integer position;
    integer b;
    reg [15:0] shifted;
    begin
      position = 0;
      for (b = 0; b < 16; b = b + 1) begin
        if (count[b]) begin
          position = b;
        end
      end
      shifted = count << (15 - position);
      if (count == 16'd0) begin
        count_to_fp = {FP_W{1'b0}};
      end else begin
        count_to_fp = {1'b0, 8'd127 + position[7:0], shifted[14:0], 8'd0};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // states
  localparam [3:0] P_IDLE = 4'd0;
  localparam [3:0] P_INFO_RD = 4'd1;
  localparam [3:0] P_INFO_CAP = 4'd2;
  localparam [3:0] P_INFO_CHK = 4'd3;
  localparam [3:0] P_TR_CONV = 4'd4;
  localparam [3:0] P_TR_ISSUE = 4'd5;
  localparam [3:0] P_TR_WAIT = 4'd6;
  localparam [3:0] P_MU_CHK = 4'd7;
  localparam [3:0] P_MU_WAIT = 4'd8;
  localparam [3:0] P_MU2_WAIT = 4'd9;
  localparam [3:0] P_LOAD = 4'd10;

  reg [3:0] state_reg;
  reg pass_reg;
  reg [IDX_W-1:0] j_reg;
  reg [IDX_W-1:0] l_reg;
  reg [WADDR_W-1:0] waddr_reg;
  reg [MADDR_W-1:0] maddr_reg;
  reg [MADDR_W-1:0] mdiag_reg;
  reg add_got_reg;
  reg mul_got_reg;
  reg read_reg;
  reg [ENTRY_W-1:0] word_reg;
  reg [FP_W-1:0] diag_reg;

  reg [FP_W-1:0] delta_reg;
  reg [FP_W-1:0] pivot_reg;
  reg [FP_W-1:0] eps_reg;
  reg [FP_W-1:0] min_energy_reg;
  reg [FP_W-1:0] min_valid_reg;
  reg [FP_W-1:0] energy_reg;
  reg [FP_W-1:0] terms_reg;
  reg [FP_W-1:0] trace_reg;
  reg [FP_W-1:0] mu_reg;
  reg [FP_W-1:0] thresh_reg[0:K-1];

  wire [IDX_W-1:0] last = pass_reg ? K_IDX : LAST_IDX;
  wire row_end = (l_reg == last);
  wire [MADDR_W-1:0] next_diag = mdiag_reg + {{(MADDR_W - IDX_W) {1'b0}}, j_reg} + {{(MADDR_W - 2) {1'b0}}, 2'd2};

  // scalar units for the trace, thresholds and loading
  wire scalar_rst_n = rst_n & ~abort;
  wire tr_issue = (state_reg == P_TR_ISSUE);
  wire mu_issue = (state_reg == P_MU_CHK) | (state_reg == P_MU_WAIT);
  wire scalar_add_valid;
  wire [FP_W-1:0] scalar_sum;
  wire scalar_mul_valid;
  wire [FP_W-1:0] scalar_product;
  reg scalar_mul_in;
  reg [FP_W-1:0] scalar_mul_a;
  reg [FP_W-1:0] scalar_mul_b;
  reg refuse_now;
  reg [`HDFE_SOLVE_REASON_W-1:0] refuse_reason;

  // tests on the capture
  wire energy_finite = (energy_reg[30:23] != 8'hff);
  wire terms_finite = (terms_reg[30:23] != 8'hff);
  wire trace_finite = (trace_reg[30:23] != 8'hff);
  wire terms_few = fp_less(terms_reg, min_valid_reg);
  wire energy_low = fp_less(energy_reg, min_energy_reg);
  wire trace_low = fp_less(trace_reg, min_energy_reg);

  always @(*) begin
    scalar_mul_in = 1'b0;
    scalar_mul_a  = pivot_reg;
    scalar_mul_b  = diag_reg;
    refuse_now    = 1'b0;
    refuse_reason = `HDFE_SOLVE_OK;
    case (state_reg)
      P_TR_ISSUE: begin
        scalar_mul_in = 1'b1;
      end
      P_INFO_CHK: begin
        if (!energy_finite || !terms_finite) begin
          refuse_now    = 1'b1;
          refuse_reason = `HDFE_SOLVE_NONFINITE;
        end else if (terms_few) begin
          refuse_now    = 1'b1;
          refuse_reason = `HDFE_SOLVE_FEW;
        end else if (energy_low) begin
          refuse_now    = 1'b1;
          refuse_reason = `HDFE_SOLVE_EMPTY;
        end
      end
      P_MU_CHK: begin
        scalar_mul_a = trace_reg;
        scalar_mul_b = INV_K;
        if (!trace_finite) begin
          refuse_now    = 1'b1;
          refuse_reason = `HDFE_SOLVE_NONFINITE;
        end else if (trace_low) begin
          refuse_now    = 1'b1;
          refuse_reason = `HDFE_SOLVE_EMPTY;
        end else begin
          scalar_mul_in = 1'b1;
        end
      end
      P_MU_WAIT: begin
        scalar_mul_a  = scalar_product;
        scalar_mul_b  = delta_reg;
        scalar_mul_in = scalar_mul_valid;
      end
      default: begin
      end
    endcase
  end

  hdfe_fp_add u_trace_add (
      .clk      (clk),
      .rst_n    (scalar_rst_n),
      .in_valid (tr_issue),
      .a        (trace_reg),
      .b        (diag_reg),
      .out_valid(scalar_add_valid),
      .sum      (scalar_sum)
  );

  hdfe_fp_mul u_scalar_mul (
      .clk      (clk),
      .rst_n    (scalar_rst_n),
      .in_valid (scalar_mul_in & (tr_issue | mu_issue)),
      .a        (scalar_mul_a),
      .b        (scalar_mul_b),
      .out_valid(scalar_mul_valid),
      .product  (scalar_product)
  );

  // the first read of a load is made in the cycle that starts it
  wire load_go = ((state_reg == P_MU2_WAIT) & scalar_mul_valid) | ((state_reg == P_IDLE) & ~start & load_start);
  wire load_read = load_go | (state_reg == P_LOAD);
  wire load_last = (state_reg == P_LOAD) & row_end & (j_reg == LAST_IDX);

  // sequence
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg   <= P_IDLE;
      pass_reg    <= 1'b0;
      j_reg       <= {IDX_W{1'b0}};
      l_reg       <= {IDX_W{1'b0}};
      waddr_reg   <= {WADDR_W{1'b0}};
      maddr_reg   <= {MADDR_W{1'b0}};
      mdiag_reg   <= {MADDR_W{1'b0}};
      add_got_reg <= 1'b0;
      mul_got_reg <= 1'b0;
    end else if (refuse_now) begin
      state_reg <= P_IDLE;
    end else begin
      case (state_reg)
        P_IDLE: begin
          if (start) begin
            state_reg <= P_INFO_RD;
          end else if (load_start) begin
            state_reg <= P_LOAD;
            pass_reg  <= load_pass;
            j_reg     <= {IDX_W{1'b0}};
            l_reg     <= {{(IDX_W - 1) {1'b0}}, 1'b1};
            waddr_reg <= {{(WADDR_W - 1) {1'b0}}, 1'b1};
            maddr_reg <= {{(MADDR_W - 1) {1'b0}}, 1'b1};
            mdiag_reg <= {MADDR_W{1'b0}};
          end
        end
        P_INFO_RD: begin
          state_reg <= P_INFO_CAP;
        end
        P_INFO_CAP: begin
          state_reg <= P_INFO_CHK;
        end
        P_INFO_CHK: begin
          state_reg <= P_TR_CONV;
          j_reg     <= {IDX_W{1'b0}};
          mdiag_reg <= {MADDR_W{1'b0}};
        end
        P_TR_CONV: begin
          state_reg <= P_TR_ISSUE;
        end
        P_TR_ISSUE: begin
          state_reg   <= P_TR_WAIT;
          add_got_reg <= 1'b0;
          mul_got_reg <= 1'b0;
        end
        P_TR_WAIT: begin
          if (scalar_add_valid) begin
            add_got_reg <= 1'b1;
          end
          if (scalar_mul_valid) begin
            mul_got_reg <= 1'b1;
          end
          if ((add_got_reg | scalar_add_valid) && (mul_got_reg | scalar_mul_valid)) begin
            if (j_reg == LAST_IDX) begin
              state_reg <= P_MU_CHK;
            end else begin
              state_reg <= P_TR_CONV;
              j_reg     <= j_reg + 1'b1;
              mdiag_reg <= next_diag;
            end
          end
        end
        P_MU_CHK: begin
          state_reg <= P_MU_WAIT;
        end
        P_MU_WAIT: begin
          if (scalar_mul_valid) begin
            state_reg <= P_MU2_WAIT;
          end
        end
        P_MU2_WAIT: begin
          if (scalar_mul_valid) begin
            state_reg <= P_LOAD;
            pass_reg  <= 1'b0;
            j_reg     <= {IDX_W{1'b0}};
            l_reg     <= {{(IDX_W - 1) {1'b0}}, 1'b1};
            waddr_reg <= {{(WADDR_W - 1) {1'b0}}, 1'b1};
            maddr_reg <= {{(MADDR_W - 1) {1'b0}}, 1'b1};
            mdiag_reg <= {MADDR_W{1'b0}};
          end
        end
        P_LOAD: begin
          waddr_reg <= waddr_reg + 1'b1;
          if (row_end) begin
            if (j_reg == LAST_IDX) begin
              state_reg <= P_IDLE;
            end else begin
              j_reg     <= j_reg + 1'b1;
              l_reg     <= j_reg + 1'b1;
              mdiag_reg <= next_diag;
              maddr_reg <= next_diag;
            end
          end else begin
            l_reg     <= l_reg + 1'b1;
            maddr_reg <= maddr_reg + {{(MADDR_W - IDX_W) {1'b0}}, l_reg} + 1'b1;
          end
        end
        default: begin
          state_reg <= P_IDLE;
        end
      endcase
    end
  end

  // data registers
  always @(posedge clk) begin
    if (state_reg == P_IDLE && start) begin
      delta_reg      <= delta;
      pivot_reg      <= pivot;
      eps_reg        <= eighth(pivot);
      min_energy_reg <= min_energy;
      min_valid_reg  <= count_to_fp(min_valid);
      trace_reg      <= {FP_W{1'b0}};
    end
    if (state_reg == P_INFO_CAP) begin
      energy_reg <= mat_rdata[FP_W-1:0];
      terms_reg  <= mat_rdata[ENTRY_W-1:FP_W];
    end
    if (state_reg == P_TR_CONV) begin
      diag_reg <= load_data[FP_W-1:0];
    end
    if (state_reg == P_TR_WAIT && scalar_add_valid) begin
      trace_reg <= scalar_sum;
    end
    if (state_reg == P_TR_WAIT && scalar_mul_valid) begin
      thresh_reg[j_reg] <= scalar_product;
    end
    if (state_reg == P_MU2_WAIT && scalar_mul_valid) begin
      mu_reg <= scalar_product;
    end
  end

  // matrix reads, each diagonal read one step ahead of its trace step
  reg               mat_re_comb;
  reg [MADDR_W-1:0] mat_raddr_comb;

  always @(*) begin
    mat_re_comb    = 1'b0;
    mat_raddr_comb = maddr_reg;
    case (state_reg)
      P_IDLE, P_MU2_WAIT: begin
        mat_re_comb    = load_go;
        mat_raddr_comb = {MADDR_W{1'b0}};
      end
      P_INFO_RD: begin
        mat_re_comb    = 1'b1;
        mat_raddr_comb = INFO_ADDR;
      end
      P_INFO_CAP: begin
        mat_re_comb    = 1'b1;
        mat_raddr_comb = {MADDR_W{1'b0}};
      end
      P_TR_ISSUE: begin
        mat_re_comb    = (j_reg != LAST_IDX);
        mat_raddr_comb = next_diag;
      end
      P_LOAD: begin
        mat_re_comb = 1'b1;
        if (l_reg == K_IDX) begin
          mat_raddr_comb = CROSS_ADDR + {{(MADDR_W - IDX_W) {1'b0}}, j_reg};
        end
      end
      default: begin
      end
    endcase
  end

  // Matrix words are registered and converted in the cycle after the
  // memory, so every load is issued one cycle after its read.
  wire read_pass = (state_reg == P_LOAD) ? pass_reg : ((state_reg == P_IDLE) & load_pass);

  reg iss_valid_reg;
  reg iss_last_reg;
  reg [WADDR_W-1:0] iss_waddr_reg;
  reg iss_diag_reg;
  reg iss_check_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      read_reg      <= 1'b0;
      iss_valid_reg <= 1'b0;
      iss_last_reg  <= 1'b0;
    end else begin
      read_reg      <= mat_re_comb;
      iss_valid_reg <= load_read;
      iss_last_reg  <= load_last;
    end
  end

  always @(posedge clk) begin
    if (read_reg) begin
      word_reg <= mat_rdata;
    end
    iss_waddr_reg <= load_go ? {WADDR_W{1'b0}} : waddr_reg;
    iss_diag_reg  <= load_go | (l_reg == j_reg);
    iss_check_reg <= ~read_pass;
  end

  wire [ EXP_W-1:0] word_exp = word_reg[`HDFE_MAT_EXP_LSB+:EXP_W];
  wire [MANT_W-1:0] word_im = word_reg[`HDFE_MAT_IM_LSB+:MANT_W];
  wire [MANT_W-1:0] word_re = word_reg[MANT_W-1:0];

  assign load_data   = {part_to_fp(word_exp, word_im), part_to_fp(word_exp, word_re)};
  assign refuse      = refuse_now;
  assign refuse_code = refuse_reason;
  assign load_end    = iss_last_reg;
  assign busy        = (state_reg != P_IDLE) | iss_valid_reg;
  assign mat_re      = mat_re_comb;
  assign mat_raddr   = mat_raddr_comb;
  assign iss_valid   = iss_valid_reg;
  assign iss_waddr   = iss_waddr_reg;
  assign iss_diag    = iss_diag_reg;
  assign iss_check   = iss_check_reg;
  assign mu          = mu_reg;
  assign eps         = eps_reg;
  assign thresh      = thresh_reg[thresh_index];

endmodule
