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
  localparam IDX_W = $clog2(K + 1);
  localparam WORK_DEPTH = K * (K + 1) / 2 + K;
  localparam WADDR_W = $clog2(WORK_DEPTH);

  `include "hdfe_solver_ops.vh"

  wire idle;
  wire solve_start = start & idle;
  reg pass_reg;
  reg nonfinite_reg;
  reg [31:0] count_reg;
  reg done_reg;
  reg refused_reg;
  reg [`HDFE_SOLVE_REASON_W-1:0] reason_reg;
  reg [31:0] cycles_reg;

  wire drained;
  wire result_bad;
  wire [FP_W-1:0] pivot_rdata;
  wire [ENTRY_W-1:0] coef_data;

  // capture tests, trace, thresholds, loads and working memory loading
  wire prep_refuse;
  wire [`HDFE_SOLVE_REASON_W-1:0] prep_code;
  wire load_start;
  wire load_end;
  wire prep_busy;
  wire [ENTRY_W-1:0] load_data;
  wire load_valid;
  wire [WADDR_W-1:0] load_waddr;
  wire load_diag;
  wire load_check;
  wire [FP_W-1:0] mu;
  wire [FP_W-1:0] eps;
  wire [IDX_W-1:0] thresh_index;
  wire [FP_W-1:0] thresh;

  hdfe_solver_prep #(
      .NUM_COEF(K),
      .IDX_W   (IDX_W),
      .WADDR_W (WADDR_W)
  ) u_prep (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .start       (solve_start),
      .delta       (delta),
      .pivot       (pivot),
      .min_energy  (min_energy),
      .min_valid   (min_valid),
      .refuse      (prep_refuse),
      .refuse_code (prep_code),
      .load_start  (load_start),
      .load_pass   (1'b1),
      .load_end    (load_end),
      .busy        (prep_busy),
      .mat_re      (mat_re),
      .mat_raddr   (mat_raddr),
      .mat_rdata   (mat_rdata),
      .load_data   (load_data),
      .iss_valid   (load_valid),
      .iss_waddr   (load_waddr),
      .iss_diag    (load_diag),
      .iss_check   (load_check),
      .mu          (mu),
      .eps         (eps),
      .thresh_index(thresh_index),
      .thresh      (thresh)
  );

  // check and solve factorizations
  wire factor_refuse;
  wire [`HDFE_SOLVE_REASON_W-1:0] factor_code;
  wire pass_end;
  wire factor_busy;
  wire factor_valid;
  wire [2:0] factor_op;
  wire factor_dst_vec;
  wire [WADDR_W-1:0] factor_waddr;
  wire [IDX_W-1:0] factor_ia;
  wire [IDX_W-1:0] factor_ib;
  wire factor_re;
  wire [WADDR_W-1:0] factor_raddr;
  wire [FP_W-1:0] rinv;
  wire rinv_we;
  wire [FP_W-1:0] rinv_new;
  wire [IDX_W-1:0] rinv_index;

  hdfe_solver_factor #(
      .NUM_COEF(K),
      .IDX_W   (IDX_W),
      .WADDR_W (WADDR_W)
  ) u_factor (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .start       (load_end),
      .pass        (pass_reg),
      .nonfinite   (nonfinite_reg),
      .drained     (drained),
      .pivot_rdata (pivot_rdata),
      .thresh_index(thresh_index),
      .thresh      (thresh),
      .refuse      (factor_refuse),
      .refuse_code (factor_code),
      .pass_end    (pass_end),
      .busy        (factor_busy),
      .iss_valid   (factor_valid),
      .iss_op      (factor_op),
      .iss_dst_vec (factor_dst_vec),
      .iss_waddr   (factor_waddr),
      .iss_ia      (factor_ia),
      .iss_ib      (factor_ib),
      .work_re     (factor_re),
      .work_raddr  (factor_raddr),
      .rinv        (rinv),
      .rinv_we     (rinv_we),
      .rinv_new    (rinv_new),
      .rinv_index  (rinv_index)
  );

  assign load_start = pass_end & ~pass_reg;

  // substitution and coefficient writes
  wire subst_refuse;
  wire subst_finish;
  wire subst_busy;
  wire subst_valid;
  wire [2:0] subst_op;
  wire [IDX_W-1:0] subst_vidx;
  wire [IDX_W-1:0] subst_ia;
  wire [IDX_W-1:0] subst_ib;
  wire subst_re;
  wire [WADDR_W-1:0] subst_raddr;
  wire [IDX_W-1:0] coef_index;

  hdfe_solver_subst #(
      .NUM_COEF(K),
      .IDX_W   (IDX_W),
      .WADDR_W (WADDR_W)
  ) u_subst (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .start     (pass_end & pass_reg),
      .nonfinite (nonfinite_reg),
      .drained   (drained),
      .refuse    (subst_refuse),
      .finish    (subst_finish),
      .busy      (subst_busy),
      .iss_valid (subst_valid),
      .iss_op    (subst_op),
      .iss_vidx  (subst_vidx),
      .iss_ia    (subst_ia),
      .iss_ib    (subst_ib),
      .work_re   (subst_re),
      .work_raddr(subst_raddr),
      .coef_index(coef_index),
      .coef_data (coef_data),
      .mat_we    (mat_we),
      .mat_waddr (mat_waddr),
      .mat_wdata (mat_wdata)
  );

  // one multiply-subtract a cycle from the unit that runs
  reg               iss_valid;
  reg [        2:0] iss_op;
  reg               iss_dst_work;
  reg               iss_dst_vec;
  reg [WADDR_W-1:0] iss_waddr;
  reg [  IDX_W-1:0] iss_vidx;
  reg [  IDX_W-1:0] iss_ia;
  reg [  IDX_W-1:0] iss_ib;
  reg               work_re;
  reg [WADDR_W-1:0] work_raddr;

  always @(*) begin
    iss_valid    = 1'b0;
    iss_op       = OP_LOAD;
    iss_dst_work = 1'b0;
    iss_dst_vec  = 1'b0;
    iss_waddr    = load_waddr;
    iss_vidx     = subst_vidx;
    iss_ia       = subst_ia;
    iss_ib       = subst_ib;
    work_re      = 1'b0;
    work_raddr   = subst_raddr;
    if (load_valid) begin
      iss_valid    = 1'b1;
      iss_dst_work = 1'b1;
    end else if (factor_busy) begin
      iss_valid    = factor_valid;
      iss_op       = factor_op;
      iss_dst_work = 1'b1;
      iss_dst_vec  = factor_dst_vec;
      iss_waddr    = factor_waddr;
      iss_vidx     = factor_ib;
      iss_ia       = factor_ia;
      iss_ib       = factor_ib;
      work_re      = factor_re;
      work_raddr   = factor_raddr;
    end else begin
      iss_valid   = subst_valid;
      iss_op      = subst_op;
      iss_dst_vec = 1'b1;
      work_re     = subst_re;
    end
  end

  // operand selection, multiply-subtract and working memory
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
      .iss_waddr   (iss_waddr),
      .iss_vidx    (iss_vidx),
      .iss_ia      (iss_ia),
      .iss_ib      (iss_ib),
      .iss_load    (load_valid & load_diag),
      .iss_check   (load_check),
      .work_re     (work_re),
      .work_raddr  (work_raddr),
      .pivot_rdata (pivot_rdata),
      .load_data   (load_data),
      .mu          (mu),
      .eps         (eps),
      .rinv        (rinv),
      .rinv_we     (rinv_we),
      .rinv_new    (rinv_new),
      .rinv_index  (rinv_index),
      .coef_index  (coef_index),
      .coef_data   (coef_data),
      .drained     (drained),
      .result_bad  (result_bad)
  );

  // solve results
  wire busy = prep_busy | factor_busy | subst_busy;
  wire refuse_now = prep_refuse | factor_refuse | subst_refuse;

  reg [`HDFE_SOLVE_REASON_W-1:0] refuse_code;

  always @(*) begin
    if (prep_refuse) begin
      refuse_code = prep_code;
    end else if (factor_refuse) begin
      refuse_code = factor_code;
    end else begin
      refuse_code = `HDFE_SOLVE_NONFINITE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_reg      <= 1'b0;
      nonfinite_reg <= 1'b0;
      count_reg     <= 32'd0;
      done_reg      <= 1'b0;
      refused_reg   <= 1'b0;
      reason_reg    <= `HDFE_SOLVE_OK;
      cycles_reg    <= 32'd0;
    end else begin
      done_reg <= 1'b0;
      if (busy) begin
        count_reg <= count_reg + 32'd1;
      end
      if (result_bad) begin
        nonfinite_reg <= 1'b1;
      end

      if (abort) begin
        pass_reg <= 1'b0;
      end else if (solve_start) begin
        refused_reg   <= 1'b0;
        reason_reg    <= `HDFE_SOLVE_OK;
        nonfinite_reg <= 1'b0;
        count_reg     <= 32'd0;
        pass_reg      <= 1'b0;
      end else if (refuse_now) begin
        done_reg    <= 1'b1;
        refused_reg <= 1'b1;
        reason_reg  <= refuse_code;
        cycles_reg  <= count_reg + 32'd1;
      end else if (subst_finish) begin
        done_reg    <= 1'b1;
        refused_reg <= 1'b0;
        reason_reg  <= `HDFE_SOLVE_OK;
        cycles_reg  <= count_reg + 32'd1;
      end else if (load_start) begin
        pass_reg <= 1'b1;
      end
    end
  end

  assign idle    = ~busy;
  assign done    = done_reg;
  assign refused = refused_reg;
  assign reason  = reason_reg;
  assign cycles  = cycles_reg;

endmodule
