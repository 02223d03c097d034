// simulation models of the PDK memory macros used by the RAM wrappers
// Contents start at zero, so that sample data from unwritten tables is
// known. The read port drives a word only in the cycle after a read and is
// unknown otherwise, which the wrappers must tolerate.

module fakeram7_256x256 (
    output reg  [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  reg [255:0] mem_reg[0:255];
  integer word;

  initial begin
    for (word = 0; word <= 255; word = word + 1) begin
      mem_reg[word] = {256{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_reg[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? mem_reg[addr_in] : {256{1'bx}};
  end

endmodule

module fakeram7_64x256 (
    output reg  [255:0] rd_out,
    input  wire [  5:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  reg [255:0] mem_reg[0:63];
  integer word;

  initial begin
    for (word = 0; word <= 63; word = word + 1) begin
      mem_reg[word] = {256{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_reg[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? mem_reg[addr_in] : {256{1'bx}};
  end

endmodule

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem_reg[0:127];
  integer word;

  initial begin
    for (word = 0; word <= 127; word = word + 1) begin
      mem_reg[word] = {64{1'b0}};
    end
  end

  // a read of the word written in the same cycle returns the old word
  always @(posedge rclk) begin
    rdata_out <= ren_in ? mem_reg[raddr_in] : {64{1'bx}};
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
