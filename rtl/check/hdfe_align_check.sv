module hdfe_align_check (
    input logic        clk,
    input logic        rst_n,
    input logic        abort,
    input logic        start,
    input logic        done,
    input logic        fail,
    input logic        cap_rd_en,
    input logic [32:0] cap_rd_addr,
    input logic        pass_req,
    input logic        str_valid,
    input logic        str_last,
    input logic [ 7:0] lag,
    input logic [31:0] frac,
    input logic [31:0] gain_i,
    input logic [31:0] gain_q,
    input logic [31:0] err,
    input logic [31:0] z_peak,
    input logic [ 4:0] state,
    input logic        results_ready,
    input logic        fifo_hold,
    input logic        windows_ready,
    input logic        adv,
    input logic [22:0] delay,
    input logic [ 1:0] round
);

  localparam int STREAM_SAMPLES = 16256;
  localparam int RUN_MAX = 60000;
  localparam int WORD_MAX = 2047;
  localparam int DELAY_MIN = -2129920;
  localparam int DELAY_MAX = 2064383;

  logic signed [22:0] delay_value;
  assign delay_value = delay;

  logic busy_reg;
  logic streaming_reg;
  logic ready_reg;
  int   run_cycles_reg;
  int   stream_count_reg;

  // reference protocol state, kept apart from the design's own
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      busy_reg         <= 1'b0;
      streaming_reg    <= 1'b0;
      ready_reg        <= 1'b0;
      run_cycles_reg   <= 0;
      stream_count_reg <= 0;
    end else begin
      if (start && !busy_reg && !streaming_reg) begin
        busy_reg       <= 1'b1;
        ready_reg      <= 1'b0;
        run_cycles_reg <= 0;
      end else if (busy_reg) begin
        run_cycles_reg <= run_cycles_reg + 1;
      end
      if (done) begin
        busy_reg  <= 1'b0;
        ready_reg <= !fail;
      end
      if (pass_req && (ready_reg || (done && !fail)) && !streaming_reg) begin
        streaming_reg    <= 1'b1;
        stream_count_reg <= 0;
      end
      if (str_valid) stream_count_reg <= stream_count_reg + 1;
      if (str_last) streaming_reg <= 1'b0;
    end
  end

  // protocol of the requester
  start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      start |-> !busy_reg && !streaming_reg)
  else $error("start while an alignment runs or a pass streams");

  pass_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      pass_req |-> (ready_reg || (done && !fail)) && !streaming_reg)
  else $error("pass_req before done, after a failure or while a pass streams");

  start_apart_from_pass :
  assert property (@(posedge clk) disable iff (!rst_n || abort) !(start && pass_req))
  else $error("start and pass_req in one cycle");

  // outcome
  fail_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) fail |-> done)
  else $error("fail without done");

  done_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy_reg)
  else $error("done without a running alignment");

  run_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) busy_reg |-> run_cycles_reg < RUN_MAX)
  else $error("alignment longer than its cycle budget");

  results_held :
  assert property (@(posedge clk) disable iff (!rst_n) !done |-> $stable(
      {lag, frac, gain_i, gain_q, err, z_peak}
  ))
  else $error("results changed without done");

  ready_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      results_ready == (ready_reg || (done && !fail)))
  else $error("pass readiness differs from the protocol");

  // stream
  stream_only_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) str_valid |-> streaming_reg)
  else $error("stream sample outside a pass");

  last_on_final_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      str_valid |-> (str_last == (stream_count_reg == STREAM_SAMPLES - 1)))
  else $error("str_last not on the last sample of the pass");

  last_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) str_last |-> str_valid)
  else $error("str_last without str_valid");

  stream_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      str_valid && !str_last |=> str_valid)
  else $error("gap inside a pass");

  serializer_balanced :
  assert property (@(posedge clk) disable iff (!rst_n || abort) fifo_hold |=> str_valid)
  else $error("held sample not sent");

  // capture port
  read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_rd_en |-> cap_rd_addr[10:0] <= WORD_MAX && cap_rd_addr[21:11] <= WORD_MAX
      && cap_rd_addr[32:22] <= WORD_MAX)
  else $error("capture read beyond the buffer");

  read_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cap_rd_en |-> busy_reg || streaming_reg)
  else $error("capture read while idle");

  advance_only_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) adv |-> windows_ready)
  else $error("window advanced before its words arrived");

  // delay steps
  delay_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay_value >= DELAY_MIN && delay_value <= DELAY_MAX)
  else $error("delay outside the interpolator's reach");

  two_steps_only :
  assert property (@(posedge clk) disable iff (!rst_n) round <= 2'd2)
  else $error("more than two delay steps");

  // abort
  abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |=> !cap_rd_en && !str_valid && !done && !fail && state == 5'd0)
  else $error("unit not quiet after abort");

endmodule

bind hdfe_align hdfe_align_check u_align_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .start        (start),
    .done         (done),
    .fail         (fail),
    .cap_rd_en    (cap_rd_en),
    .cap_rd_addr  (cap_rd_addr),
    .pass_req     (pass_req),
    .str_valid    (str_valid),
    .str_last     (str_last),
    .lag          (lag),
    .frac         (frac),
    .gain_i       (gain_i),
    .gain_q       (gain_q),
    .err          (err),
    .z_peak       (z_peak),
    .state        (state_reg),
    .results_ready(ready_reg),
    .fifo_hold    (hold_reg),
    .windows_ready(windows_ready),
    .adv          (adv),
    .delay        (delay_reg),
    .round        (round_reg)
);
