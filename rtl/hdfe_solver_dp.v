`include "hdfe_defs.vh"

module hdfe_solver_dp #(
    parameter NUM_COEF = 40,
    parameter IDX_W    = 6,
    parameter WADDR_W  = 10
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         abort,
    input  wire                         iss_valid,
    input  wire [                  2:0] iss_op,
    input  wire                         iss_dst_work,
    input  wire                         iss_dst_vec,
    input  wire [          WADDR_W-1:0] iss_waddr,
    input  wire [            IDX_W-1:0] iss_vidx,
    input  wire [            IDX_W-1:0] iss_ia,
    input  wire [            IDX_W-1:0] iss_ib,
    input  wire                         iss_load,
    input  wire                         iss_check,
    input  wire                         work_re,
    input  wire [          WADDR_W-1:0] work_raddr,
    output wire [       `HDFE_FP_W-1:0] pivot_rdata,
    input  wire [`HDFE_MAT_ENTRY_W-1:0] load_data,
    input  wire [       `HDFE_FP_W-1:0] mu,
    input  wire [       `HDFE_FP_W-1:0] eps,
    input  wire [       `HDFE_FP_W-1:0] rinv,
    input  wire                         rinv_we,
    input  wire [       `HDFE_FP_W-1:0] rinv_new,
    input  wire [            IDX_W-1:0] rinv_index,
    input  wire [            IDX_W-1:0] coef_index,
    output wire [`HDFE_MAT_ENTRY_W-1:0] coef_data,
    output wire                         drained,
    output wire                         result_bad
);

  localparam K = NUM_COEF;
  localparam FP_W = `HDFE_FP_W;
  localparam ENTRY_W = `HDFE_MAT_ENTRY_W;
  localparam WORK_DEPTH = K * (K + 1) / 2 + K;
  localparam TAG_W = 2 + WADDR_W + IDX_W;
  localparam [FP_W-1:0] ONE = 32'h3f800000;

  `include "hdfe_solver_ops.vh"

  wire [ENTRY_W-1:0] work_rdata;
  reg [FP_W-1:0] rinv_arr_reg[0:K-1];
  reg [ENTRY_W-1:0] vec_reg[0:K];

  always @(posedge clk) begin
    if (rinv_we) begin
      rinv_arr_reg[rinv_index] <= rinv_new;
    end
  end

  // operand stage, one cycle after the memory reads
  reg               r_valid_reg;
  reg [        2:0] r_op_reg;
  reg               r_dst_work_reg;
  reg               r_dst_vec_reg;
  reg [WADDR_W-1:0] r_waddr_reg;
  reg [  IDX_W-1:0] r_vidx_reg;
  reg [  IDX_W-1:0] r_ia_reg;
  reg [  IDX_W-1:0] r_ib_reg;
  reg               r_load_reg;
  reg               r_check_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= iss_valid;
    end
  end

  always @(posedge clk) begin
    r_op_reg       <= iss_op;
    r_dst_work_reg <= iss_dst_work;
    r_dst_vec_reg  <= iss_dst_vec;
    r_waddr_reg    <= iss_waddr;
    r_vidx_reg     <= iss_vidx;
    r_ia_reg       <= iss_ia;
    r_ib_reg       <= iss_ib;
    r_load_reg     <= iss_load;
    r_check_reg    <= iss_check;
  end

  wire [ENTRY_W-1:0] vec_a = vec_reg[r_ia_reg];
  wire [ENTRY_W-1:0] vec_b = vec_reg[r_ib_reg];
  reg                op_conj;
  reg  [ENTRY_W-1:0] op_a;
  reg  [ENTRY_W-1:0] op_b;
  reg  [ENTRY_W-1:0] op_c;

  always @(*) begin
    op_conj = 1'b0;
    op_a    = {ENTRY_W{1'b0}};
    op_b    = {ENTRY_W{1'b0}};
    op_c    = work_rdata;
    case (r_op_reg)
      OP_LOAD: begin
        op_b = {{FP_W{1'b0}}, ONE};
        op_c = load_data;
        if (r_load_reg && r_check_reg) begin
          op_a = {{FP_W{1'b0}}, ~eps[FP_W-1], eps[FP_W-2:0]};
          op_b = load_data;
        end else if (r_load_reg) begin
          op_a = {{FP_W{1'b0}}, ~mu[FP_W-1], mu[FP_W-2:0]};
        end
      end
      OP_SCALE: begin
        op_a = {{FP_W{1'b0}}, ~rinv[FP_W-1], rinv[FP_W-2:0]};
        op_b = work_rdata;
        op_c = {ENTRY_W{1'b0}};
      end
      OP_UPDATE: begin
        op_conj = 1'b1;
        op_a    = vec_a;
        op_b    = vec_b;
      end
      OP_WSCALE: begin
        op_a = {{FP_W{1'b0}}, ~rinv_arr_reg[r_ia_reg][FP_W-1], rinv_arr_reg[r_ia_reg][FP_W-2:0]};
        op_b = vec_b;
        op_c = {ENTRY_W{1'b0}};
      end
      OP_BACK: begin
        op_a = work_rdata;
        op_b = vec_b;
        op_c = vec_a;
      end
      OP_COPY: begin
        op_c = work_rdata;
      end
      default: begin
      end
    endcase
  end

  wire               cmac_busy;
  wire               cmac_valid;
  wire [ENTRY_W-1:0] cmac_result;
  wire [  TAG_W-1:0] cmac_tag;

  // operand register, so the selects and the memory read stay out of the multipliers
  reg                o_valid_reg;
  reg                o_conj_reg;
  reg  [ENTRY_W-1:0] o_a_reg;
  reg  [ENTRY_W-1:0] o_b_reg;
  reg  [ENTRY_W-1:0] o_c_reg;
  reg  [  TAG_W-1:0] o_tag_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      o_valid_reg <= 1'b0;
    end else begin
      o_valid_reg <= r_valid_reg;
    end
  end

  always @(posedge clk) begin
    o_conj_reg <= op_conj;
    o_a_reg    <= op_a;
    o_b_reg    <= op_b;
    o_c_reg    <= op_c;
    o_tag_reg  <= {r_dst_work_reg, r_dst_vec_reg, r_waddr_reg, r_vidx_reg};
  end

  hdfe_solver_cmac #(
      .TAG_W(TAG_W)
  ) u_cmac (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (o_valid_reg),
      .conj     (o_conj_reg),
      .a        (o_a_reg),
      .b        (o_b_reg),
      .c        (o_c_reg),
      .in_tag   (o_tag_reg),
      .busy     (cmac_busy),
      .out_valid(cmac_valid),
      .result   (cmac_result),
      .out_tag  (cmac_tag)
  );

  wire               out_work = cmac_valid & cmac_tag[TAG_W-1];
  wire               out_vec = cmac_valid & cmac_tag[TAG_W-2];
  wire [WADDR_W-1:0] out_waddr = cmac_tag[IDX_W+:WADDR_W];
  wire [  IDX_W-1:0] out_vidx = cmac_tag[IDX_W-1:0];

  hdfe_solver_mem #(
      .DEPTH (WORK_DEPTH),
      .ADDR_W(WADDR_W)
  ) u_work (
      .clk    (clk),
      .rd_en  (work_re),
      .rd_addr(work_raddr),
      .rd_data(work_rdata),
      .wr_en  (out_work),
      .wr_addr(out_waddr),
      .wr_data(cmac_result)
  );

  always @(posedge clk) begin
    if (out_vec) begin
      vec_reg[out_vidx] <= cmac_result;
    end
  end

  assign pivot_rdata = work_rdata[FP_W-1:0];
  assign coef_data = vec_reg[coef_index];
  assign drained = ~r_valid_reg & ~o_valid_reg & ~cmac_busy;
  assign result_bad = cmac_valid & ((cmac_result[30:23] == 8'hff) | (cmac_result[62:55] == 8'hff));

endmodule
