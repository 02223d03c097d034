`include "hdfe_defs.vh"

module hdfe_solver_subst #(
    parameter NUM_COEF = 40,
    parameter IDX_W    = 6,
    parameter WADDR_W  = 10
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         abort,
    input  wire                         start,
    input  wire                         nonfinite,
    input  wire                         drained,
    output wire                         refuse,
    output wire                         finish,
    output wire                         busy,
    output wire                         iss_valid,
    output wire [                  2:0] iss_op,
    output wire [            IDX_W-1:0] iss_vidx,
    output wire [            IDX_W-1:0] iss_ia,
    output wire [            IDX_W-1:0] iss_ib,
    output wire                         work_re,
    output wire [          WADDR_W-1:0] work_raddr,
    output wire [            IDX_W-1:0] coef_index,
    input  wire [`HDFE_MAT_ENTRY_W-1:0] coef_data,
    output wire                         mat_we,
    output wire [ `HDFE_MAT_ADDR_W-1:0] mat_waddr,
    output wire [`HDFE_MAT_ENTRY_W-1:0] mat_wdata
);

  localparam K = NUM_COEF;
  localparam ENTRY_W = `HDFE_MAT_ENTRY_W;
  localparam MADDR_W = `HDFE_MAT_ADDR_W;
  localparam LAST_N = K - 1;
  localparam [IDX_W-1:0] LAST_IDX = LAST_N[IDX_W-1:0];
  localparam [WADDR_W-1:0] K_WADDR = K[WADDR_W-1:0];
  localparam [MADDR_W-1:0] COEF_BASE = `HDFE_MAT_WORDS;

  `include "hdfe_solver_ops.vh"

  // states
  localparam [2:0] B_IDLE = 3'd0;
  localparam [2:0] B_COPY = 3'd1;
  localparam [2:0] B_DRAIN = 3'd2;
  localparam [2:0] B_W = 3'd3;
  localparam [2:0] B_UPD = 3'd4;
  localparam [2:0] B_FINAL = 3'd5;
  localparam [2:0] B_WRITE = 3'd6;

  reg [2:0] state_reg;
  reg [2:0] resume_reg;
  reg [IDX_W-1:0] i_reg;
  reg [IDX_W-1:0] j_reg;
  reg [WADDR_W-1:0] waddr_reg;
  reg mat_we_reg;
  reg [MADDR_W-1:0] mat_waddr_reg;
  reg [ENTRY_W-1:0] mat_wdata_reg;

  wire [WADDR_W-1:0] next_column = waddr_reg + K_WADDR - {{(WADDR_W - IDX_W) {1'b0}}, i_reg};
  wire refuse_now = (state_reg == B_FINAL) & nonfinite;
  wire last_write = (state_reg == B_WRITE) & (i_reg == LAST_IDX);

  // sequence
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg  <= B_IDLE;
      resume_reg <= B_IDLE;
      i_reg      <= {IDX_W{1'b0}};
      j_reg      <= {IDX_W{1'b0}};
      waddr_reg  <= {WADDR_W{1'b0}};
      mat_we_reg <= 1'b0;
    end else begin
      mat_we_reg <= 1'b0;
      if (refuse_now) begin
        state_reg <= B_IDLE;
      end else begin
        case (state_reg)
          B_IDLE: begin
            if (start) begin
              state_reg <= B_COPY;
              i_reg     <= {IDX_W{1'b0}};
              waddr_reg <= K_WADDR;
            end
          end
          B_COPY: begin
            waddr_reg <= next_column;
            i_reg     <= i_reg + 1'b1;
            if (i_reg == LAST_IDX) begin
              state_reg  <= B_DRAIN;
              resume_reg <= B_W;
              j_reg      <= LAST_IDX;
            end
          end
          B_DRAIN: begin
            if (drained) begin
              state_reg <= resume_reg;
            end
          end
          B_W: begin
            state_reg  <= B_DRAIN;
            resume_reg <= (j_reg == {IDX_W{1'b0}}) ? B_FINAL : B_UPD;
            i_reg      <= {IDX_W{1'b0}};
            waddr_reg  <= {{(WADDR_W - IDX_W) {1'b0}}, j_reg};
          end
          B_UPD: begin
            waddr_reg <= next_column;
            i_reg     <= i_reg + 1'b1;
            if (i_reg + 1'b1 == j_reg) begin
              state_reg  <= B_DRAIN;
              resume_reg <= B_W;
              j_reg      <= j_reg - 1'b1;
            end
          end
          B_FINAL: begin
            state_reg <= B_WRITE;
            i_reg     <= {IDX_W{1'b0}};
          end
          B_WRITE: begin
            mat_we_reg <= 1'b1;
            i_reg      <= i_reg + 1'b1;
            if (i_reg == LAST_IDX) begin
              state_reg <= B_IDLE;
            end
          end
          default: begin
            state_reg <= B_IDLE;
          end
        endcase
      end
    end
  end

  // coefficient writes
  always @(posedge clk) begin
    if (state_reg == B_WRITE) begin
      mat_waddr_reg <= COEF_BASE + {{(MADDR_W - IDX_W) {1'b0}}, i_reg};
      mat_wdata_reg <= coef_data;
    end
  end

  // issue and working memory reads
  wire copying = (state_reg == B_COPY);
  wire scaling = (state_reg == B_W);
  wire updating = (state_reg == B_UPD);

  assign refuse     = refuse_now;
  assign finish     = last_write;
  assign busy       = (state_reg != B_IDLE);
  assign iss_valid  = copying | scaling | updating;
  assign iss_op     = copying ? OP_COPY : (scaling ? OP_WSCALE : OP_BACK);
  assign iss_vidx   = scaling ? j_reg : i_reg;
  assign iss_ia     = scaling ? j_reg : i_reg;
  assign iss_ib     = j_reg;
  assign work_re    = copying | updating;
  assign work_raddr = waddr_reg;
  assign coef_index = i_reg;
  assign mat_we     = mat_we_reg;
  assign mat_waddr  = mat_waddr_reg;
  assign mat_wdata  = mat_wdata_reg;

endmodule
