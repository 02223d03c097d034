module hdfe_axis_check #(
    parameter int DATA_W = 32,
    parameter int USER_W = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser,
    input logic              tvalid,
    input logic              tready
);

  property p_held;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        {tdata, tuser}
    );
  endproperty

  held :
  assert property (p_held)
  else $error("stream beat changed before tready");

endmodule

bind hdfe_tx_ingress hdfe_axis_check #(
    .DATA_W($bits(s_axis_tdata)),
    .USER_W($bits(s_axis_tuser))
) u_axis_check (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (s_axis_tdata),
    .tuser (s_axis_tuser),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready)
);

bind hdfe_tx_output hdfe_axis_check #(
    .DATA_W($bits(m_axis_tdata)),
    .USER_W(1)
) u_axis_check (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (m_axis_tdata),
    .tuser (1'b0),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready)
);

bind hdfe_obs_capture hdfe_axis_check #(
    .DATA_W($bits(s_axis_obs_tdata)),
    .USER_W(1)
) u_axis_check (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (s_axis_obs_tdata),
    .tuser (1'b0),
    .tvalid(s_axis_obs_tvalid),
    .tready(s_axis_obs_tready)
);
