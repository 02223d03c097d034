`include "hdfe_defs.vh"

module hdfe_ne_accum_check #(
    parameter int NUM_COEF  = 40,
    parameter int NUM_LANES = 64
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         abort,
    input logic                         start,
    input logic                         done,
    input logic                         busy,
    input logic                         pass_req,
    input logic                         str_valid,
    input logic                         str_last,
    input logic                         mat_we,
    input logic [ `HDFE_MAT_ADDR_W-1:0] mat_waddr,
    input logic [`HDFE_MAT_ENTRY_W-1:0] mat_wdata,
    input logic [                  7:0] passes,
    input logic                         shift,
    input logic                         fill_active,
    input logic                         conv_write
);

  localparam int ENTRIES = NUM_COEF * (NUM_COEF + 1) / 2;
  localparam int PASSES = (ENTRIES + NUM_LANES - 1) / NUM_LANES;
  localparam int NORM_ADDR = ENTRIES + NUM_COEF;
  localparam int MANT_W = `HDFE_MAT_MANT_W;

  logic pass_open;
  logic [15:0] samples;
  logic stopped;
  logic [`HDFE_MAT_WORDS-1:0] written;

  // parts of a block word
  logic signed [MANT_W:0] part_re;
  logic signed [MANT_W:0] part_im;
  logic [MANT_W:0] size_re;
  logic [MANT_W:0] size_im;
  logic [MANT_W:0] size_max;

  assign part_re  = $signed(mat_wdata[MANT_W-1:0]);
  assign part_im  = $signed(mat_wdata[`HDFE_MAT_IM_LSB+:MANT_W]);
  assign size_re  = part_re < 0 ? -part_re : part_re;
  assign size_im  = part_im < 0 ? -part_im : part_im;
  assign size_max = size_re > size_im ? size_re : size_im;

  // stream bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      pass_open <= 1'b0;
      samples   <= 16'd0;
    end else begin
      if (pass_req) begin
        pass_open <= 1'b1;
        samples   <= 16'd0;
      end else if (str_valid) begin
        samples <= samples + 16'd1;
        if (str_last) pass_open <= 1'b0;
      end
    end
  end

  // write bookkeeping of one accumulation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped <= 1'b1;
      written <= '0;
    end else if (start && !busy) begin
      stopped <= 1'b0;
      written <= '0;
    end else begin
      if (abort) stopped <= 1'b1;
      if (mat_we) written[mat_waddr[`HDFE_MAT_ADDR_W-2:0]] <= 1'b1;
    end
  end

  stream_only_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) str_valid |-> pass_open)
  else $error("stream sample while no pass is open");

  last_closes_full_pass :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      (str_valid && pass_open) |-> (str_last == (samples == `HDFE_STREAM_SAMPLES - 1)))
  else $error("pass is not %0d samples long", `HDFE_STREAM_SAMPLES);

  request_while_closed :
  assert property (@(posedge clk) disable iff (!rst_n) pass_req |-> (!pass_open && busy))
  else $error("pass requested while a pass is open or the accumulator is idle");

  write_matrix_only :
  assert property (@(posedge clk) disable iff (!rst_n) mat_we |-> !mat_waddr[`HDFE_MAT_ADDR_W-1])
  else $error("accumulator write outside the matrix region");

  write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      mat_we |-> !written[mat_waddr[`HDFE_MAT_ADDR_W-2:0]])
  else $error("matrix entry %0d written twice in one accumulation", mat_waddr);

  no_write_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> !mat_we)
  else $error("matrix write after an abort");

  block_word_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mat_we && mat_waddr < NORM_ADDR && mat_wdata != '0) |->
      (mat_wdata[`HDFE_MAT_ENTRY_W-1:`HDFE_MAT_EXP_LSB] != '0 && size_max >= (1 << (MANT_W - 2))))
  else $error("matrix word at %0d is not normalized: %h", mat_waddr, mat_wdata);

  fill_words_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mat_we && mat_waddr > NORM_ADDR) |-> mat_wdata == '0)
  else $error("unused matrix entry %0d written with %h", mat_waddr, mat_wdata);

  done_with_every_entry :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (&written && passes == PASSES))
  else $error("done before every entry was written");

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("done held longer than one cycle");

  fill_before_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) shift |-> !fill_active)
  else $error("write-back started while the zero fill runs");

  one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) conv_write |-> !fill_active)
  else $error("zero fill and write-back meet on the write port");

endmodule

bind hdfe_ne_accum hdfe_ne_accum_check #(
    .NUM_COEF (NUM_COEF),
    .NUM_LANES(NUM_LANES)
) u_ne_accum_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .abort      (abort),
    .start      (start),
    .done       (done),
    .busy       (state_reg != 3'd0),
    .pass_req   (pass_req),
    .str_valid  (str_valid),
    .str_last   (str_last),
    .mat_we     (mat_we),
    .mat_waddr  (mat_waddr),
    .mat_wdata  (mat_wdata),
    .passes     (passes),
    .shift      (shift),
    .fill_active(fill_active),
    .conv_write (conv_write)
);
