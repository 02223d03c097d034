module hdfe_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

`ifdef SYNTHESIS

  localparam FLOP_MAX_BITS = 4096;

  generate
    if (WIDTH == 64 && DEPTH == 128 && ADDR_W == 7) begin : g_macro_128x64
      wire [WIDTH-1:0] macro_rdata;
      reg              fresh_reg;
      reg  [WIDTH-1:0] hold_reg;

      // write mask tied high for whole-word writes
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(macro_rdata),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({WIDTH{1'b1}})
      );

      // the macro output is valid only in the cycle after a read
      always @(posedge clk) begin
        fresh_reg <= rd_en;
        if (fresh_reg) begin
          hold_reg <= macro_rdata;
        end
      end

      assign rd_data = fresh_reg ? macro_rdata : hold_reg;
    end else if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_unsupported
      // no macro of this shape, stop elaboration here rather than build flops
      hdfe_ram_1r1w_shape_has_no_macro u_no_macro ();
    end
  endgenerate

`else

  reg     [WIDTH-1:0] mem_reg     [0:DEPTH-1];
  reg     [WIDTH-1:0] rd_data_reg;

  // random power-up contents
  integer             word;
  integer             bit_index;
  reg     [     31:0] chunk;
  reg     [WIDTH-1:0] fill;
  initial begin
    for (word = 0; word < DEPTH; word = word + 1) begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        if (bit_index % 32 == 0) begin
          chunk = $urandom;
        end
        fill[bit_index] = chunk[bit_index%32];
      end
      mem_reg[word] = fill;
    end
  end

  // a read of the word written in the same cycle returns the old word
  always @(posedge clk) begin
    if (wr_en) begin
      mem_reg[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data_reg <= mem_reg[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;

`endif

endmodule
