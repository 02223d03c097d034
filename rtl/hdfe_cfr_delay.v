`include "hdfe_defs.vh"

module hdfe_cfr_delay #(
    parameter DELAY = 192
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    adv,
    input  wire [`HDFE_CPLX_W-1:0] s_data,
    input  wire [  `HDFE_SB_W-1:0] s_sb,
    output wire [`HDFE_CPLX_W-1:0] m_data,
    output wire [  `HDFE_SB_W-1:0] m_sb,
    output wire                    m_live
);

  localparam CW = `HDFE_CPLX_W;
  localparam SBW = `HDFE_SB_W;
  localparam ADDR_W = 7;
  localparam WORDS = 128;
  // m_data is one register short of the stage output, so read the pair of
  // the sample DELAY - 3 behind the one entering
  localparam integer READ_BACK_WORDS = (DELAY - 2) / 2;
  localparam integer FILL_LAST_INT = DELAY - 1;
  localparam [ADDR_W-1:0] READ_BACK = READ_BACK_WORDS[ADDR_W-1:0];
  localparam [7:0] FILL_LAST = FILL_LAST_INT[7:0];

  reg  [       CW-1:0] hold_reg;
  reg                  phase_reg;
  reg  [   ADDR_W-1:0] write_addr_reg;
  reg  [       CW-1:0] data_reg;
  reg  [DELAY*SBW-1:0] sb_reg;
  reg  [          7:0] fill_reg;

  wire [   ADDR_W-1:0] read_addr;
  wire [     2*CW-1:0] read_data;

  // two samples a word, the earlier one in the low half
  assign read_addr = write_addr_reg - READ_BACK + {{(ADDR_W - 1) {1'b0}}, phase_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg      <= 1'b0;
      write_addr_reg <= {ADDR_W{1'b0}};
      fill_reg       <= 8'd0;
    end else if (adv) begin
      phase_reg <= ~phase_reg;
      if (phase_reg) begin
        write_addr_reg <= write_addr_reg + 1'b1;
      end
      if (fill_reg != FILL_LAST) begin
        fill_reg <= fill_reg + 8'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      hold_reg <= s_data;
      data_reg <= phase_reg ? read_data[2*CW-1:CW] : read_data[CW-1:0];
    end
  end

  hdfe_ram_1r1w #(
      .WIDTH (2 * CW),
      .DEPTH (WORDS),
      .ADDR_W(ADDR_W)
  ) u_line (
      .clk    (clk),
      .rd_en  (adv),
      .rd_addr(read_addr),
      .rd_data(read_data),
      .wr_en  (adv & phase_reg),
      .wr_addr(write_addr_reg),
      .wr_data({s_data, hold_reg})
  );

  // sideband beside the RAM, one vector so that simulators shift it whole
  always @(posedge clk) begin
    if (!rst_n) sb_reg <= {(DELAY * SBW) {1'b0}};
    else if (adv) sb_reg <= {sb_reg[(DELAY-1)*SBW-1:0], s_sb};
  end

  assign m_data = data_reg;
  assign m_sb   = sb_reg[DELAY*SBW-1-:SBW];
  assign m_live = (fill_reg == FILL_LAST);

endmodule
