module hdfe_solver_check #(
    parameter int NUM_COEF = 40
) (
    input logic        clk,
    input logic        rst_n,
    input logic        abort,
    input logic        start,
    input logic        done,
    input logic        refused,
    input logic [ 3:0] reason,
    input logic        mat_re,
    input logic [10:0] mat_raddr,
    input logic        mat_we,
    input logic [10:0] mat_waddr,
    input logic        busy,
    input logic        load_valid,
    input logic [ 2:0] unit_busy,
    input logic        drained
);

  localparam int COEF_BASE = 1024;

  logic wrote_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || start) wrote_reg <= 1'b0;
    else if (mat_we) wrote_reg <= 1'b1;
  end

  // results
  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  refused_has_reason :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (refused == (reason != 4'd0)));

  accepted_wrote_all :
  assert property (@(posedge clk) disable iff (!rst_n) done && !refused |-> mat_we && mat_waddr == COEF_BASE + NUM_COEF - 1);

  // coefficients only after the whole solve
  refused_wrote_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) done && refused |-> !wrote_reg && !mat_we);

  write_in_coef_region :
  assert property (@(posedge clk) disable iff (!rst_n) mat_we |-> mat_waddr >= COEF_BASE && mat_waddr < COEF_BASE + NUM_COEF);

  read_in_matrix_region :
  assert property (@(posedge clk) disable iff (!rst_n) mat_re |-> mat_raddr < COEF_BASE);

  // a load converts the word read in the cycle before
  load_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> $past(mat_re));

  // one unit at a time
  one_unit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(unit_busy));

  // abort
  abort_stops :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !busy && !done && !mat_we && drained);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy || abort);

  idle_is_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !start |-> !mat_re && (drained || $past(
      abort
  )));

endmodule

bind hdfe_solver hdfe_solver_check #(
    .NUM_COEF(NUM_COEF)
) u_solver_check (
    .clk(clk),
    .rst_n(rst_n),
    .abort(abort),
    .start(start),
    .done(done),
    .refused(refused),
    .reason(reason),
    .mat_re(mat_re),
    .mat_raddr(mat_raddr),
    .mat_we(mat_we),
    .mat_waddr(mat_waddr),
    .busy(busy),
    .load_valid(load_valid),
    .unit_busy({prep_busy, factor_busy, subst_busy}),
    .drained(drained)
);
