`include "hdfe_defs.vh"

module hdfe_solver_factor #(
    parameter NUM_COEF = 40,
    parameter IDX_W    = 6,
    parameter WADDR_W  = 10
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            abort,
    input  wire                            start,
    input  wire                            pass,
    input  wire                            nonfinite,
    input  wire                            drained,
    input  wire [          `HDFE_FP_W-1:0] pivot_rdata,
    output wire [               IDX_W-1:0] thresh_index,
    input  wire [          `HDFE_FP_W-1:0] thresh,
    output wire                            refuse,
    output wire [`HDFE_SOLVE_REASON_W-1:0] refuse_code,
    output wire                            pass_end,
    output wire                            busy,
    output wire                            iss_valid,
    output wire [                     2:0] iss_op,
    output wire                            iss_dst_vec,
    output wire [             WADDR_W-1:0] iss_waddr,
    output wire [               IDX_W-1:0] iss_ia,
    output wire [               IDX_W-1:0] iss_ib,
    output wire                            work_re,
    output wire [             WADDR_W-1:0] work_raddr,
    output wire [          `HDFE_FP_W-1:0] rinv,
    output wire                            rinv_we,
    output wire [          `HDFE_FP_W-1:0] rinv_new,
    output wire [               IDX_W-1:0] rinv_index
);

  localparam K = NUM_COEF;
  localparam FP_W = `HDFE_FP_W;
  localparam LAST_N = K - 1;
  localparam [IDX_W-1:0] LAST_IDX = LAST_N[IDX_W-1:0];
  localparam [IDX_W-1:0] K_IDX = K[IDX_W-1:0];

  `include "hdfe_solver_ops.vh"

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

  // states
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_DRAIN = 3'd1;
  localparam [2:0] F_PIV_RD = 3'd2;
  localparam [2:0] F_PIV_CAP = 3'd3;
  localparam [2:0] F_PIV_CHK = 3'd4;
  localparam [2:0] F_RSQ = 3'd5;
  localparam [2:0] F_SCALE = 3'd6;
  localparam [2:0] F_UPD = 3'd7;

  reg [2:0] state_reg;
  reg resume_end_reg;
  reg resume_upd_reg;
  reg end_reg;
  reg [IDX_W-1:0] i_reg;
  reg [IDX_W-1:0] j_reg;
  reg [IDX_W-1:0] l_reg;
  reg [WADDR_W-1:0] waddr_reg;
  reg [WADDR_W-1:0] rowstart_reg;
  reg [FP_W-1:0] piv_reg;
  reg [FP_W-1:0] rinv_reg;

  wire [IDX_W-1:0] last = pass ? K_IDX : LAST_IDX;
  wire row_end = (l_reg == last);

  // pivot test
  wire pivot_finite = (piv_reg[30:23] != 8'hff);
  wire pivot_low = fp_less(piv_reg, thresh);
  reg refuse_now;
  reg [`HDFE_SOLVE_REASON_W-1:0] refuse_reason;

  always @(*) begin
    refuse_now    = 1'b0;
    refuse_reason = `HDFE_SOLVE_OK;
    if (state_reg == F_PIV_CHK) begin
      // the smallest usable pivot is 2^-125, so its half is still normal
      if (nonfinite || !pivot_finite) begin
        refuse_now    = 1'b1;
        refuse_reason = `HDFE_SOLVE_NONFINITE;
      end else if (piv_reg[FP_W-1] || piv_reg[30:24] == 7'd0) begin
        refuse_now    = 1'b1;
        refuse_reason = pass ? `HDFE_SOLVE_NONFINITE : `HDFE_SOLVE_SINGULAR;
      end else if (!pass && pivot_low) begin
        refuse_now    = 1'b1;
        refuse_reason = `HDFE_SOLVE_SINGULAR;
      end
    end else if (end_reg && nonfinite) begin
      refuse_now    = 1'b1;
      refuse_reason = `HDFE_SOLVE_NONFINITE;
    end
  end

  // pivot reciprocal square root
  wire            rsqrt_start = (state_reg == F_PIV_CHK) & ~refuse_now;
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

  // sequence
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg      <= F_IDLE;
      resume_end_reg <= 1'b0;
      resume_upd_reg <= 1'b0;
      end_reg        <= 1'b0;
      i_reg          <= {IDX_W{1'b0}};
      j_reg          <= {IDX_W{1'b0}};
      l_reg          <= {IDX_W{1'b0}};
      waddr_reg      <= {WADDR_W{1'b0}};
      rowstart_reg   <= {WADDR_W{1'b0}};
    end else begin
      end_reg <= 1'b0;
      if (refuse_now || end_reg) begin
        state_reg <= F_IDLE;
      end else begin
        case (state_reg)
          F_IDLE: begin
            if (start) begin
              state_reg      <= F_DRAIN;
              resume_end_reg <= 1'b0;
              resume_upd_reg <= 1'b0;
              i_reg          <= {IDX_W{1'b0}};
              rowstart_reg   <= {WADDR_W{1'b0}};
            end
          end
          F_DRAIN: begin
            if (drained) begin
              if (resume_end_reg) begin
                state_reg <= F_IDLE;
                end_reg   <= 1'b1;
              end else if (resume_upd_reg) begin
                state_reg <= F_UPD;
              end else begin
                state_reg <= F_PIV_RD;
              end
            end
          end
          F_PIV_RD: begin
            state_reg <= F_PIV_CAP;
          end
          F_PIV_CAP: begin
            state_reg <= F_PIV_CHK;
          end
          F_PIV_CHK: begin
            state_reg <= F_RSQ;
          end
          F_RSQ: begin
            if (rsqrt_done) begin
              state_reg <= F_SCALE;
              l_reg     <= i_reg;
              waddr_reg <= rowstart_reg;
            end
          end
          F_SCALE: begin
            waddr_reg <= waddr_reg + 1'b1;
            l_reg     <= l_reg + 1'b1;
            if (row_end) begin
              state_reg      <= F_DRAIN;
              resume_end_reg <= (i_reg == LAST_IDX);
              resume_upd_reg <= (i_reg != LAST_IDX);
              j_reg          <= i_reg + 1'b1;
              l_reg          <= i_reg + 1'b1;
              rowstart_reg   <= waddr_reg + 1'b1;
            end
          end
          F_UPD: begin
            waddr_reg <= waddr_reg + 1'b1;
            if (row_end) begin
              if (j_reg == LAST_IDX) begin
                state_reg      <= F_DRAIN;
                resume_upd_reg <= 1'b0;
                i_reg          <= i_reg + 1'b1;
              end else begin
                j_reg <= j_reg + 1'b1;
                l_reg <= j_reg + 1'b1;
              end
            end else begin
              l_reg <= l_reg + 1'b1;
            end
          end
          default: begin
            state_reg <= F_IDLE;
          end
        endcase
      end
    end
  end

  // data registers
  always @(posedge clk) begin
    if (state_reg == F_PIV_CAP) begin
      piv_reg <= pivot_rdata;
    end
    if (state_reg == F_RSQ && rsqrt_done) begin
      rinv_reg <= rsqrt_y;
    end
  end

  // issue and working memory reads
  wire scaling = (state_reg == F_SCALE);
  wire updating = (state_reg == F_UPD);

  assign thresh_index = i_reg;
  assign refuse       = refuse_now;
  assign refuse_code  = refuse_reason;
  assign pass_end     = end_reg & ~nonfinite;
  assign busy         = (state_reg != F_IDLE) | end_reg;
  assign iss_valid    = scaling | updating;
  assign iss_op       = scaling ? OP_SCALE : OP_UPDATE;
  assign iss_dst_vec  = scaling;
  assign iss_waddr    = waddr_reg;
  assign iss_ia       = j_reg;
  assign iss_ib       = l_reg;
  assign work_re      = (state_reg == F_PIV_RD) | scaling | updating;
  assign work_raddr   = (state_reg == F_PIV_RD) ? rowstart_reg : waddr_reg;
  assign rinv         = rinv_reg;
  assign rinv_we      = (state_reg == F_RSQ) & rsqrt_done;
  assign rinv_new     = rsqrt_y;
  assign rinv_index   = i_reg;

endmodule
