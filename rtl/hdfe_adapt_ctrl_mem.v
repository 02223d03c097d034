`include "hdfe_defs.vh"

module hdfe_adapt_ctrl_mem (
    input  wire                         clk,
    input  wire                         hw_rst_n,
    input  wire                         processing,
    input  wire [    `HDFE_PHASE_W-1:0] phase,
    input  wire                         acc_we,
    input  wire [ `HDFE_MAT_ADDR_W-1:0] acc_waddr,
    input  wire [`HDFE_MAT_ENTRY_W-1:0] acc_wdata,
    input  wire                         solve_re,
    input  wire [ `HDFE_MAT_ADDR_W-1:0] solve_raddr,
    input  wire                         solve_we,
    input  wire [ `HDFE_MAT_ADDR_W-1:0] solve_waddr,
    input  wire [`HDFE_MAT_ENTRY_W-1:0] solve_wdata,
    input  wire                         build_re,
    input  wire [ `HDFE_MAT_ADDR_W-1:0] build_raddr,
    output wire                         mat_we,
    output wire [ `HDFE_MAT_ADDR_W-1:0] mat_waddr,
    output wire [`HDFE_MAT_ENTRY_W-1:0] mat_wdata,
    output wire                         mat_re,
    output wire [ `HDFE_MAT_ADDR_W-1:0] mat_raddr,
    input  wire [`HDFE_MAT_ENTRY_W-1:0] mat_rdata,
    input  wire                         s_mat_req_valid,
    output wire                         s_mat_req_ready,
    input  wire                         s_mat_req_write,
    input  wire [ `HDFE_TGT_ADDR_W-1:0] s_mat_req_addr,
    input  wire [ `HDFE_AXI_DATA_W-1:0] s_mat_req_wdata,
    input  wire [                  3:0] s_mat_req_wen,
    output wire                         s_mat_rsp_valid,
    output wire [ `HDFE_AXI_DATA_W-1:0] s_mat_rsp_rdata,
    output wire                         s_mat_rsp_err
);

  localparam ADDR_W = `HDFE_MAT_ADDR_W;
  localparam ENTRY_W = `HDFE_MAT_ENTRY_W;
  localparam WORD_W = ADDR_W - 1;

  // port owners
  wire                        acc_phase = phase == `HDFE_PHASE_ACCUM;
  wire                        solve_phase = phase == `HDFE_PHASE_SOLVE;
  wire                        build_phase = phase == `HDFE_PHASE_BUILD;

  // bus beats, two entries each
  wire                        accept = s_mat_req_valid & s_mat_req_ready;
  wire                        read_ok = ~s_mat_req_write & ~processing;
  wire [          WORD_W-1:0] word = s_mat_req_addr[WORD_W-1:0];
  wire [          ADDR_W-1:0] entry_lo = {word, 1'b0};

  reg                         s1_valid_reg;
  reg                         s1_err_reg;
  reg                         s1_read_reg;
  reg  [          WORD_W-1:0] s1_word_reg;
  reg                         s2_valid_reg;
  reg                         s2_err_reg;
  reg                         s2_read_reg;
  reg  [         ENTRY_W-1:0] s2_lo_reg;
  reg                         rsp_valid_reg;
  reg                         rsp_err_reg;
  reg  [`HDFE_AXI_DATA_W-1:0] rsp_rdata_reg;

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      s1_valid_reg  <= 1'b0;
      s1_err_reg    <= 1'b0;
      s1_read_reg   <= 1'b0;
      s2_valid_reg  <= 1'b0;
      s2_err_reg    <= 1'b0;
      s2_read_reg   <= 1'b0;
      rsp_valid_reg <= 1'b0;
      rsp_err_reg   <= 1'b0;
    end else begin
      s1_valid_reg  <= accept;
      s1_err_reg    <= ~read_ok;
      s1_read_reg   <= accept & read_ok;
      s2_valid_reg  <= s1_valid_reg;
      s2_err_reg    <= s1_err_reg;
      s2_read_reg   <= s1_read_reg;
      rsp_valid_reg <= s2_valid_reg;
      rsp_err_reg   <= s2_err_reg;
    end
  end

  always @(posedge clk) begin
    if (accept) s1_word_reg <= word;
    if (s1_read_reg) begin
      s2_lo_reg <= mat_rdata;
    end
  end

  always @(posedge clk) begin
    if (s2_read_reg) rsp_rdata_reg <= {mat_rdata, s2_lo_reg};
  end

  // the second entry of a beat takes the read port in the next cycle
  assign s_mat_req_ready = ~s1_read_reg;
  assign s_mat_rsp_valid = rsp_valid_reg;
  assign s_mat_rsp_err = rsp_err_reg;
  assign s_mat_rsp_rdata = rsp_rdata_reg;

  // memory ports
  assign mat_we = (acc_phase & acc_we) | (solve_phase & solve_we);
  assign mat_waddr = solve_phase ? solve_waddr : acc_waddr;
  assign mat_wdata = solve_phase ? solve_wdata : acc_wdata;
  assign mat_re = solve_phase ? solve_re : build_phase ? build_re : (accept & read_ok) | s1_read_reg;
  assign mat_raddr = solve_phase ? solve_raddr : build_phase ? build_raddr :
      s1_read_reg ? {s1_word_reg, 1'b1} : entry_lo;

  // writes are refused whole, and the word index stays inside the region
  wire unused_ok = &{
    1'b0, s_mat_req_wdata, s_mat_req_wen, s_mat_req_addr[`HDFE_TGT_ADDR_W-1:WORD_W]
  };

endmodule
