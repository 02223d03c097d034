module hdfe_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef SYNTHESIS

  localparam FLOP_MAX_BITS = 4096;

  generate
    if (WIDTH == 256 && DEPTH == 256 && ADDR_W == 8) begin : g_macro_256x256
      wire [WIDTH-1:0] macro_rdata;
      reg              fresh_reg;
      reg  [WIDTH-1:0] hold_reg;

      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (macro_rdata)
      );

      // the macro output is valid only in the cycle after a read
      always @(posedge clk) begin
        fresh_reg <= en & ~we;
        if (fresh_reg) begin
          hold_reg <= macro_rdata;
        end
      end

      assign rdata = fresh_reg ? macro_rdata : hold_reg;
    end else if (WIDTH == 256 && DEPTH == 64 && ADDR_W == 6) begin : g_macro_64x256
      wire [WIDTH-1:0] macro_rdata;
      reg              fresh_reg;
      reg  [WIDTH-1:0] hold_reg;

      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (macro_rdata)
      );

      // the macro output is valid only in the cycle after a read
      always @(posedge clk) begin
        fresh_reg <= en & ~we;
        if (fresh_reg) begin
          hold_reg <= macro_rdata;
        end
      end

      assign rdata = fresh_reg ? macro_rdata : hold_reg;
    end else if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_unsupported
      // no macro of this shape, stop elaboration here rather than build flops
      hdfe_ram_sp_shape_has_no_macro u_no_macro ();
    end
  endgenerate

`else

  reg     [WIDTH-1:0] mem_reg   [0:DEPTH-1];
  reg     [WIDTH-1:0] rdata_reg;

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

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        rdata_reg <= mem_reg[addr];
      end
    end
  end

  assign rdata = rdata_reg;

`endif

endmodule
