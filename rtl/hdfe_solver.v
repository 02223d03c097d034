`include "hdfe_defs.vh"

module hdfe_solver #(
    parameter NUM_COEF = 40
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            abort,
    input  wire                            start,
    output wire                            done,
    output wire                            refused,
    output wire [`HDFE_SOLVE_REASON_W-1:0] reason,
    input  wire [          `HDFE_FP_W-1:0] delta,
    input  wire [          `HDFE_FP_W-1:0] pivot,
    input  wire [          `HDFE_FP_W-1:0] min_energy,
    input  wire [                    15:0] min_valid,
    output wire                            mat_re,
    output wire [    `HDFE_MAT_ADDR_W-1:0] mat_raddr,
    input  wire [   `HDFE_MAT_ENTRY_W-1:0] mat_rdata,
    output wire                            mat_we,
    output wire [    `HDFE_MAT_ADDR_W-1:0] mat_waddr,
    output wire [   `HDFE_MAT_ENTRY_W-1:0] mat_wdata,
    output wire [                    31:0] cycles
);

  localparam K = NUM_COEF;
  localparam FP_W = `HDFE_FP_W;
  localparam ENTRY_W = `HDFE_MAT_ENTRY_W;
  localparam MADDR_W = `HDFE_MAT_ADDR_W;
  localparam IDX_W = $clog2(K + 1);
  localparam GRAM_N = K * (K + 1) / 2;
  localparam WORK_DEPTH = GRAM_N + K;
  localparam WADDR_W = $clog2(WORK_DEPTH);
  localparam INFO_N = GRAM_N + K;
  localparam LAST_N = K - 1;
  localparam [MADDR_W-1:0] CROSS_ADDR = GRAM_N[MADDR_W-1:0];
  localparam [MADDR_W-1:0] INFO_ADDR = INFO_N[MADDR_W-1:0];
  localparam [MADDR_W-1:0] COEF_BASE = `HDFE_MAT_WORDS;
  localparam [IDX_W-1:0] LAST_IDX = LAST_N[IDX_W-1:0];
  localparam [IDX_W-1:0] K_IDX = K[IDX_W-1:0];
  localparam [WADDR_W-1:0] K_WADDR = K[WADDR_W-1:0];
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

  // FP32 order, for values that are not NaN
  function fp_less;
    input [FP_W-1:0] x;
    input [FP_W-1:0] y;
    reg [FP_W-1:0] x_key;
    reg [FP_W-1:0] y_key;
    begin
      x_key   = x[FP_W-1] ? -{1'b0, x[FP_W-2:0]} : {1'b0, x[FP_W-2:0]};
      y_key   = y[FP_W-1] ? -{1'b0, y[FP_W-2:0]} : {1'b0, y[FP_W-2:0]};
      fp_less = $signed(x_key) < $signed(y_key);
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

  function fp_finite;
    input [7:0] exponent;
    begin
      fp_finite = (exponent != 8'hff);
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
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_INFO_RD = 5'd1;
  localparam [4:0] S_INFO_CAP = 5'd2;
  localparam [4:0] S_INFO_CHK = 5'd3;
  localparam [4:0] S_TR_RD = 5'd4;
  localparam [4:0] S_TR_ISSUE = 5'd5;
  localparam [4:0] S_TR_WAIT = 5'd6;
  localparam [4:0] S_MU_CHK = 5'd7;
  localparam [4:0] S_MU_WAIT = 5'd8;
  localparam [4:0] S_MU2_WAIT = 5'd9;
  localparam [4:0] S_LOAD = 5'd10;
  localparam [4:0] S_DRAIN = 5'd11;
  localparam [4:0] S_PIV_RD = 5'd12;
  localparam [4:0] S_PIV_CAP = 5'd13;
  localparam [4:0] S_PIV_CHK = 5'd14;
  localparam [4:0] S_RSQ = 5'd15;
  localparam [4:0] S_SCALE = 5'd16;
  localparam [4:0] S_UPD = 5'd17;
  localparam [4:0] S_PASS_END = 5'd18;
  localparam [4:0] S_COPY = 5'd19;
  localparam [4:0] S_BS_W = 5'd20;
  localparam [4:0] S_BS_UPD = 5'd21;
  localparam [4:0] S_FINAL = 5'd22;
  localparam [4:0] S_WRITE = 5'd23;

  // multiply-subtract operations
  `include "hdfe_solver_ops.vh"

  reg [4:0] state_reg;
  reg [4:0] resume_reg;
  reg pass_reg;
  reg [IDX_W-1:0] i_reg;
  reg [IDX_W-1:0] j_reg;
  reg [IDX_W-1:0] l_reg;
  reg [WADDR_W-1:0] waddr_reg;
  reg [WADDR_W-1:0] rowstart_reg;
  reg [MADDR_W-1:0] maddr_reg;
  reg [MADDR_W-1:0] mdiag_reg;
  reg nonfinite_reg;
  reg add_got_reg;
  reg mul_got_reg;
  reg [31:0] count_reg;

  reg [FP_W-1:0] delta_reg;
  reg [FP_W-1:0] pivot_reg;
  reg [FP_W-1:0] eps_reg;
  reg [FP_W-1:0] min_energy_reg;
  reg [FP_W-1:0] min_valid_reg;
  reg [FP_W-1:0] energy_reg;
  reg [FP_W-1:0] terms_reg;
  reg [FP_W-1:0] trace_reg;
  reg [FP_W-1:0] mu_reg;
  reg [FP_W-1:0] piv_reg;
  reg [FP_W-1:0] rinv_reg;

  reg [FP_W-1:0] thresh_reg[0:K-1];

  reg done_reg;
  reg refused_reg;
  reg [`HDFE_SOLVE_REASON_W-1:0] reason_reg;
  reg [31:0] cycles_reg;
  reg mat_we_reg;
  reg [MADDR_W-1:0] mat_waddr_reg;
  reg [ENTRY_W-1:0] mat_wdata_reg;

  wire [IDX_W-1:0] last = pass_reg ? K_IDX : LAST_IDX;
  wire row_end = (l_reg == last);

  // scalar units for the trace, thresholds and loading
  wire scalar_rst_n = rst_n & ~abort;
  wire tr_issue = (state_reg == S_TR_ISSUE);
  wire mu_issue = (state_reg == S_MU_CHK) | (state_reg == S_MU_WAIT);
  wire scalar_add_valid;
  wire [FP_W-1:0] scalar_sum;
  wire scalar_mul_valid;
  wire [FP_W-1:0] scalar_product;
  reg scalar_mul_in;
  reg [FP_W-1:0] scalar_mul_a;
  reg [FP_W-1:0] scalar_mul_b;
  reg refuse_now;
  reg [`HDFE_SOLVE_REASON_W-1:0] refuse_code;

  // tests on the capture and the pivots
  wire energy_finite = fp_finite(energy_reg[30:23]);
  wire terms_finite = fp_finite(terms_reg[30:23]);
  wire trace_finite = fp_finite(trace_reg[30:23]);
  wire pivot_finite = fp_finite(piv_reg[30:23]);
  wire terms_few = fp_less(terms_reg, min_valid_reg);
  wire energy_low = fp_less(energy_reg, min_energy_reg);
  wire trace_low = fp_less(trace_reg, min_energy_reg);
  wire pivot_low = fp_less(piv_reg, thresh_reg[i_reg]);

  always @(*) begin
    scalar_mul_in = 1'b0;
    scalar_mul_a  = pivot_reg;
    scalar_mul_b  = mat_rdata[FP_W-1:0];
    refuse_now    = 1'b0;
    refuse_code   = `HDFE_SOLVE_OK;
    case (state_reg)
      S_TR_ISSUE: begin
        scalar_mul_in = 1'b1;
      end
      S_INFO_CHK: begin
        if (!energy_finite || !terms_finite) begin
          refuse_now  = 1'b1;
          refuse_code = `HDFE_SOLVE_NONFINITE;
        end else if (terms_few) begin
          refuse_now  = 1'b1;
          refuse_code = `HDFE_SOLVE_FEW;
        end else if (energy_low) begin
          refuse_now  = 1'b1;
          refuse_code = `HDFE_SOLVE_EMPTY;
        end
      end
      S_MU_CHK: begin
        scalar_mul_a = trace_reg;
        scalar_mul_b = INV_K;
        if (!trace_finite) begin
          refuse_now  = 1'b1;
          refuse_code = `HDFE_SOLVE_NONFINITE;
        end else if (trace_low) begin
          refuse_now  = 1'b1;
          refuse_code = `HDFE_SOLVE_EMPTY;
        end else begin
          scalar_mul_in = 1'b1;
        end
      end
      S_MU_WAIT: begin
        scalar_mul_a  = scalar_product;
        scalar_mul_b  = delta_reg;
        scalar_mul_in = scalar_mul_valid;
      end
      S_PIV_CHK: begin
        // the smallest usable pivot is 2^-125, so its half is still normal
        if (nonfinite_reg || !pivot_finite) begin
          refuse_now  = 1'b1;
          refuse_code = `HDFE_SOLVE_NONFINITE;
        end else if (piv_reg[FP_W-1] || piv_reg[30:24] == 7'd0) begin
          refuse_now  = 1'b1;
          refuse_code = pass_reg ? `HDFE_SOLVE_NONFINITE : `HDFE_SOLVE_SINGULAR;
        end else if (!pass_reg && pivot_low) begin
          refuse_now  = 1'b1;
          refuse_code = `HDFE_SOLVE_SINGULAR;
        end
      end
      S_PASS_END, S_FINAL: begin
        if (nonfinite_reg) begin
          refuse_now  = 1'b1;
          refuse_code = `HDFE_SOLVE_NONFINITE;
        end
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
      .b        (mat_rdata[FP_W-1:0]),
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

  // pivot reciprocal square root
  wire            rsqrt_start = (state_reg == S_PIV_CHK) & ~refuse_now;
  wire            rsqrt_done;
  wire [FP_W-1:0] rsqrt_y;

  hdfe_solver_rsqrt u_rsqrt (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(abort),
      .start(rsqrt_start),
      .x    (piv_reg),
      .done (rsqrt_done),
      .y    (rsqrt_y)
  );

  // issue of one multiply-subtract a cycle
  reg               iss_valid;
  reg [        2:0] iss_op;
  reg               iss_dst_work;
  reg               iss_dst_vec;
  reg [  IDX_W-1:0] iss_vidx;
  reg [  IDX_W-1:0] iss_ia;
  reg [  IDX_W-1:0] iss_ib;
  reg               iss_diag;
  reg               work_re;
  reg [WADDR_W-1:0] work_raddr;
  reg               mat_re_comb;
  reg [MADDR_W-1:0] mat_raddr_comb;

  always @(*) begin
    iss_valid      = 1'b0;
    iss_op         = OP_LOAD;
    iss_dst_work   = 1'b0;
    iss_dst_vec    = 1'b0;
    iss_vidx       = l_reg;
    iss_ia         = j_reg;
    iss_ib         = l_reg;
    iss_diag       = (l_reg == j_reg);
    work_re        = 1'b0;
    work_raddr     = waddr_reg;
    mat_re_comb    = 1'b0;
    mat_raddr_comb = maddr_reg;
    case (state_reg)
      S_INFO_RD: begin
        mat_re_comb    = 1'b1;
        mat_raddr_comb = INFO_ADDR;
      end
      S_TR_RD: begin
        mat_re_comb    = 1'b1;
        mat_raddr_comb = mdiag_reg;
      end
      S_LOAD: begin
        iss_valid = 1'b1;
        iss_dst_work = 1'b1;
        mat_re_comb = 1'b1;
        mat_raddr_comb = (l_reg == K_IDX) ? CROSS_ADDR + {{(MADDR_W - IDX_W) {1'b0}}, j_reg} : maddr_reg;
      end
      S_PIV_RD: begin
        work_re    = 1'b1;
        work_raddr = rowstart_reg;
      end
      S_SCALE: begin
        iss_valid    = 1'b1;
        iss_op       = OP_SCALE;
        iss_dst_work = 1'b1;
        iss_dst_vec  = 1'b1;
        work_re      = 1'b1;
      end
      S_UPD: begin
        iss_valid    = 1'b1;
        iss_op       = OP_UPDATE;
        iss_dst_work = 1'b1;
        work_re      = 1'b1;
      end
      S_COPY: begin
        iss_valid   = 1'b1;
        iss_op      = OP_COPY;
        iss_dst_vec = 1'b1;
        iss_vidx    = i_reg;
        work_re     = 1'b1;
      end
      S_BS_W: begin
        iss_valid   = 1'b1;
        iss_op      = OP_WSCALE;
        iss_dst_vec = 1'b1;
        iss_vidx    = j_reg;
        iss_ia      = j_reg;
        iss_ib      = j_reg;
      end
      S_BS_UPD: begin
        iss_valid   = 1'b1;
        iss_op      = OP_BACK;
        iss_dst_vec = 1'b1;
        iss_vidx    = i_reg;
        iss_ia      = i_reg;
        iss_ib      = j_reg;
        work_re     = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // operand selection, multiply-subtract and working memory
  wire               drained;
  wire               result_bad;
  wire [   FP_W-1:0] pivot_rdata;
  wire [ENTRY_W-1:0] coef_data;

  hdfe_solver_dp #(
      .NUM_COEF(K),
      .IDX_W   (IDX_W),
      .WADDR_W (WADDR_W)
  ) u_dp (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .iss_valid   (iss_valid),
      .iss_op      (iss_op),
      .iss_dst_work(iss_dst_work),
      .iss_dst_vec (iss_dst_vec),
      .iss_waddr   (waddr_reg),
      .iss_vidx    (iss_vidx),
      .iss_ia      (iss_ia),
      .iss_ib      (iss_ib),
      .iss_load    (iss_diag),
      .iss_check   (~pass_reg),
      .work_re     (work_re),
      .work_raddr  (work_raddr),
      .pivot_rdata (pivot_rdata),
      .mat_rdata   (mat_rdata),
      .mu          (mu_reg),
      .eps         (eps_reg),
      .rinv        (rinv_reg),
      .rinv_we     (state_reg == S_RSQ && rsqrt_done),
      .rinv_new    (rsqrt_y),
      .rinv_index  (i_reg),
      .coef_index  (i_reg),
      .coef_data   (coef_data),
      .drained     (drained),
      .result_bad  (result_bad)
  );

  // sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_IDLE;
      resume_reg    <= S_IDLE;
      pass_reg      <= 1'b0;
      i_reg         <= {IDX_W{1'b0}};
      j_reg         <= {IDX_W{1'b0}};
      l_reg         <= {IDX_W{1'b0}};
      waddr_reg     <= {WADDR_W{1'b0}};
      rowstart_reg  <= {WADDR_W{1'b0}};
      maddr_reg     <= {MADDR_W{1'b0}};
      mdiag_reg     <= {MADDR_W{1'b0}};
      nonfinite_reg <= 1'b0;
      add_got_reg   <= 1'b0;
      mul_got_reg   <= 1'b0;
      count_reg     <= 32'd0;
      done_reg      <= 1'b0;
      refused_reg   <= 1'b0;
      reason_reg    <= `HDFE_SOLVE_OK;
      cycles_reg    <= 32'd0;
      mat_we_reg    <= 1'b0;
    end else begin
      done_reg   <= 1'b0;
      mat_we_reg <= 1'b0;
      if (state_reg != S_IDLE) begin
        count_reg <= count_reg + 32'd1;
      end
      if (result_bad) begin
        nonfinite_reg <= 1'b1;
      end

      if (abort) begin
        state_reg <= S_IDLE;
      end else if (refuse_now) begin
        state_reg   <= S_IDLE;
        done_reg    <= 1'b1;
        refused_reg <= 1'b1;
        reason_reg  <= refuse_code;
        cycles_reg  <= count_reg + 32'd1;
      end else begin
        case (state_reg)
          S_IDLE: begin
            if (start) begin
              state_reg     <= S_INFO_RD;
              refused_reg   <= 1'b0;
              reason_reg    <= `HDFE_SOLVE_OK;
              nonfinite_reg <= 1'b0;
              count_reg     <= 32'd0;
              pass_reg      <= 1'b0;
            end
          end
          S_INFO_RD: begin
            state_reg <= S_INFO_CAP;
          end
          S_INFO_CAP: begin
            state_reg <= S_INFO_CHK;
          end
          S_INFO_CHK: begin
            state_reg <= S_TR_RD;
            i_reg     <= {IDX_W{1'b0}};
            mdiag_reg <= {MADDR_W{1'b0}};
          end
          S_TR_RD: begin
            state_reg <= S_TR_ISSUE;
          end
          S_TR_ISSUE: begin
            state_reg   <= S_TR_WAIT;
            add_got_reg <= 1'b0;
            mul_got_reg <= 1'b0;
          end
          S_TR_WAIT: begin
            if (scalar_add_valid) begin
              add_got_reg <= 1'b1;
            end
            if (scalar_mul_valid) begin
              mul_got_reg <= 1'b1;
            end
            if ((add_got_reg | scalar_add_valid) && (mul_got_reg | scalar_mul_valid)) begin
              if (i_reg == LAST_IDX) begin
                state_reg <= S_MU_CHK;
              end else begin
                state_reg <= S_TR_RD;
                i_reg <= i_reg + 1'b1;
                mdiag_reg <= mdiag_reg + {{(MADDR_W - IDX_W) {1'b0}}, i_reg} + {{(MADDR_W - 2) {1'b0}}, 2'd2};
              end
            end
          end
          S_MU_CHK: begin
            state_reg <= S_MU_WAIT;
          end
          S_MU_WAIT: begin
            if (scalar_mul_valid) begin
              state_reg <= S_MU2_WAIT;
            end
          end
          S_MU2_WAIT: begin
            if (scalar_mul_valid) begin
              state_reg <= S_LOAD;
              j_reg     <= {IDX_W{1'b0}};
              l_reg     <= {IDX_W{1'b0}};
              waddr_reg <= {WADDR_W{1'b0}};
              maddr_reg <= {MADDR_W{1'b0}};
              mdiag_reg <= {MADDR_W{1'b0}};
            end
          end
          S_LOAD: begin
            waddr_reg <= waddr_reg + 1'b1;
            if (row_end) begin
              if (j_reg == LAST_IDX) begin
                state_reg    <= S_DRAIN;
                resume_reg   <= S_PIV_RD;
                i_reg        <= {IDX_W{1'b0}};
                rowstart_reg <= {WADDR_W{1'b0}};
              end else begin
                j_reg <= j_reg + 1'b1;
                l_reg <= j_reg + 1'b1;
                mdiag_reg <= mdiag_reg + {{(MADDR_W - IDX_W) {1'b0}}, j_reg} + {{(MADDR_W - 2) {1'b0}}, 2'd2};
                maddr_reg <= mdiag_reg + {{(MADDR_W - IDX_W) {1'b0}}, j_reg} + {{(MADDR_W - 2) {1'b0}}, 2'd2};
              end
            end else begin
              l_reg     <= l_reg + 1'b1;
              maddr_reg <= maddr_reg + {{(MADDR_W - IDX_W) {1'b0}}, l_reg} + 1'b1;
            end
          end
          S_DRAIN: begin
            if (drained) begin
              state_reg <= resume_reg;
            end
          end
          S_PIV_RD: begin
            state_reg <= S_PIV_CAP;
          end
          S_PIV_CAP: begin
            state_reg <= S_PIV_CHK;
          end
          S_PIV_CHK: begin
            state_reg <= S_RSQ;
          end
          S_RSQ: begin
            if (rsqrt_done) begin
              state_reg <= S_SCALE;
              l_reg     <= i_reg;
              waddr_reg <= rowstart_reg;
            end
          end
          S_SCALE: begin
            waddr_reg <= waddr_reg + 1'b1;
            l_reg     <= l_reg + 1'b1;
            if (row_end) begin
              state_reg    <= S_DRAIN;
              resume_reg   <= (i_reg == LAST_IDX) ? S_PASS_END : S_UPD;
              j_reg        <= i_reg + 1'b1;
              l_reg        <= i_reg + 1'b1;
              rowstart_reg <= waddr_reg + 1'b1;
            end
          end
          S_UPD: begin
            waddr_reg <= waddr_reg + 1'b1;
            if (row_end) begin
              if (j_reg == LAST_IDX) begin
                state_reg  <= S_DRAIN;
                resume_reg <= S_PIV_RD;
                i_reg      <= i_reg + 1'b1;
              end else begin
                j_reg <= j_reg + 1'b1;
                l_reg <= j_reg + 1'b1;
              end
            end else begin
              l_reg <= l_reg + 1'b1;
            end
          end
          S_PASS_END: begin
            if (!pass_reg) begin
              state_reg <= S_LOAD;
              pass_reg  <= 1'b1;
              j_reg     <= {IDX_W{1'b0}};
              l_reg     <= {IDX_W{1'b0}};
              waddr_reg <= {WADDR_W{1'b0}};
              maddr_reg <= {MADDR_W{1'b0}};
              mdiag_reg <= {MADDR_W{1'b0}};
            end else begin
              state_reg <= S_COPY;
              i_reg     <= {IDX_W{1'b0}};
              waddr_reg <= K_WADDR;
            end
          end
          S_COPY: begin
            waddr_reg <= waddr_reg + K_WADDR - {{(WADDR_W - IDX_W) {1'b0}}, i_reg};
            i_reg     <= i_reg + 1'b1;
            if (i_reg == LAST_IDX) begin
              state_reg  <= S_DRAIN;
              resume_reg <= S_BS_W;
              j_reg      <= LAST_IDX;
            end
          end
          S_BS_W: begin
            state_reg  <= S_DRAIN;
            resume_reg <= (j_reg == {IDX_W{1'b0}}) ? S_FINAL : S_BS_UPD;
            i_reg      <= {IDX_W{1'b0}};
            waddr_reg  <= {{(WADDR_W - IDX_W) {1'b0}}, j_reg};
          end
          S_BS_UPD: begin
            waddr_reg <= waddr_reg + K_WADDR - {{(WADDR_W - IDX_W) {1'b0}}, i_reg};
            i_reg     <= i_reg + 1'b1;
            if (i_reg + 1'b1 == j_reg) begin
              state_reg  <= S_DRAIN;
              resume_reg <= S_BS_W;
              j_reg      <= j_reg - 1'b1;
            end
          end
          S_FINAL: begin
            state_reg <= S_WRITE;
            i_reg     <= {IDX_W{1'b0}};
          end
          S_WRITE: begin
            mat_we_reg <= 1'b1;
            i_reg      <= i_reg + 1'b1;
            if (i_reg == LAST_IDX) begin
              state_reg   <= S_IDLE;
              done_reg    <= 1'b1;
              refused_reg <= 1'b0;
              reason_reg  <= `HDFE_SOLVE_OK;
              cycles_reg  <= count_reg + 32'd1;
            end
          end
          default: begin
            state_reg <= S_IDLE;
          end
        endcase
      end
    end
  end

  // data registers
  always @(posedge clk) begin
    if (state_reg == S_IDLE && start) begin
      delta_reg      <= delta;
      pivot_reg      <= pivot;
      eps_reg        <= eighth(pivot);
      min_energy_reg <= min_energy;
      min_valid_reg  <= count_to_fp(min_valid);
      trace_reg      <= {FP_W{1'b0}};
    end
    if (state_reg == S_INFO_CAP) begin
      energy_reg <= mat_rdata[FP_W-1:0];
      terms_reg  <= mat_rdata[ENTRY_W-1:FP_W];
    end
    if (state_reg == S_TR_WAIT && scalar_add_valid) begin
      trace_reg <= scalar_sum;
    end
    if (state_reg == S_TR_WAIT && scalar_mul_valid) begin
      thresh_reg[i_reg] <= scalar_product;
    end
    if (state_reg == S_MU2_WAIT && scalar_mul_valid) begin
      mu_reg <= scalar_product;
    end
    if (state_reg == S_PIV_CAP) begin
      piv_reg <= pivot_rdata;
    end
    if (state_reg == S_RSQ && rsqrt_done) begin
      rinv_reg <= rsqrt_y;
    end
    if (state_reg == S_WRITE) begin
      mat_waddr_reg <= COEF_BASE + {{(MADDR_W - IDX_W) {1'b0}}, i_reg};
      mat_wdata_reg <= coef_data;
    end
  end

  assign done      = done_reg;
  assign refused   = refused_reg;
  assign reason    = reason_reg;
  assign cycles    = cycles_reg;
  assign mat_re    = mat_re_comb;
  assign mat_raddr = mat_raddr_comb;
  assign mat_we    = mat_we_reg;
  assign mat_waddr = mat_waddr_reg;
  assign mat_wdata = mat_wdata_reg;

endmodule
