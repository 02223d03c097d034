`include "hdfe_defs.vh"

module hdfe_out_egress (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   adv,
    input  wire [`HDFE_DAC_W-1:0] s_data,
    // only the token and flip bits leave the path
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `HDFE_SB_W-1:0] s_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`HDFE_DAC_W-1:0] m_axis_tdata,
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire                   room_q,
    output wire                   exit_tok,
    output wire                   exit_flip
);

  localparam integer DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam integer COUNT_W = 3;
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  // pointers and fill level
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg valid_reg;
  reg room_reg;

  wire push = adv;
  wire pop = valid_reg & m_axis_tready;

  wire [COUNT_W-1:0] count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, push}
      - {{(COUNT_W - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
      valid_reg  <= 1'b0;
      room_reg   <= 1'b0;
    end else begin
      wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, push};
      rd_ptr_reg <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, pop};
      count_reg  <= count_next;
      valid_reg  <= (count_next != {COUNT_W{1'b0}});
      room_reg   <= (count_next != FULL);
    end
  end

  // storage, read only while valid
  reg [`HDFE_DAC_W-1:0] mem_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= s_data;
    end
  end

  assign m_axis_tdata  = mem_reg[rd_ptr_reg];
  assign m_axis_tvalid = valid_reg;
  assign room_q        = room_reg;
  assign exit_tok      = push & s_sb[`HDFE_SB_TOK];
  assign exit_flip     = push & s_sb[`HDFE_SB_FLIP];

endmodule
