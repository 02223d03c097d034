module hdfe_apb_check #(
    parameter int ADDR_W = 16,
    parameter int DATA_W = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic [  ADDR_W-1:0] paddr,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [  DATA_W-1:0] pwdata,
    input logic [DATA_W/8-1:0] pstrb,
    input logic [         2:0] pprot,
    input logic                pready,
    input logic [  DATA_W-1:0] prdata,
    input logic                pslverr
);

  wire setup = psel && !penable;
  wire access = psel && penable;

  // phases
  property p_enable_after_setup;
    @(posedge clk) disable iff (!rst_n) access |-> $past(
        setup
    ) || $past(
        access && !pready
    );
  endproperty

  property p_setup_to_access;
    @(posedge clk) disable iff (!rst_n) setup |=> access;
  endproperty

  // request held through the access phase
  property p_request_stable;
    @(posedge clk) disable iff (!rst_n) setup || (access && !pready) |=> $stable(
        {paddr, pwrite, pwdata, pstrb, pprot}
    );
  endproperty

  property p_one_wait_state;
    @(posedge clk) disable iff (!rst_n) access && !pready |=> access && pready;
  endproperty

  // exactly one wait state, response quiet outside the ready cycle
  property p_first_access_waits;
    @(posedge clk) disable iff (!rst_n) access && $past(
        setup
    ) |-> !pready;
  endproperty

  property p_ready_in_access;
    @(posedge clk) disable iff (!rst_n) pready |-> access && $past(
        access && !pready
    );
  endproperty

  property p_response_quiet;
    @(posedge clk) disable iff (!rst_n) !pready |-> !pslverr && prdata == '0;
  endproperty

  property p_no_read_data_on_write;
    @(posedge clk) disable iff (!rst_n) pready && pwrite |-> prdata == '0;
  endproperty

  enable_after_setup :
  assert property (p_enable_after_setup)
  else $error("penable without a setup phase");
  setup_to_access :
  assert property (p_setup_to_access)
  else $error("setup phase not followed by access");
  request_stable :
  assert property (p_request_stable)
  else $error("apb request changed in the access phase");
  one_wait_state :
  assert property (p_one_wait_state)
  else $error("pready later than one wait state");
  first_access_waits :
  assert property (p_first_access_waits)
  else $error("pready in the first access cycle");
  ready_in_access :
  assert property (p_ready_in_access)
  else $error("pready outside the second access cycle");
  response_quiet :
  assert property (p_response_quiet)
  else $error("prdata or pslverr set without pready");
  no_read_data_on_write :
  assert property (p_no_read_data_on_write)
  else $error("prdata set on a write");

endmodule

bind hdfe_apb_regs hdfe_apb_check u_apb_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .paddr  (s_apb_paddr),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .pwdata (s_apb_pwdata),
    .pstrb  (s_apb_pstrb),
    .pprot  (s_apb_pprot),
    .pready (s_apb_pready),
    .prdata (s_apb_prdata),
    .pslverr(s_apb_pslverr)
);
