`include "hdfe_defs.vh"

module hdfe_builder_formal #(
    parameter integer NUM_ANT  = 2,
    parameter integer NUM_LUT  = 2,
    parameter integer NUM_COEF = 4
) (
    input wire                                 clk,
    input wire                                 engine_rst_n,
    input wire                                 abort,
    input wire                                 start,
    input wire [                          1:0] ant,
    input wire [                         31:0] tag_epoch,
    input wire                                 tag_bank,
    input wire [        `HDFE_DPD_SCALE_W-1:0] scale,
    input wire [               `HDFE_MU_W-1:0] mu,
    input wire [          `HDFE_LIM_SAT_W-1:0] sat_limit,
    input wire [NUM_COEF*`HDFE_COEF_MAP_W-1:0] coef_map,
    input wire [               NUM_ANT*32-1:0] epoch,
    input wire [                  NUM_ANT-1:0] act_bank,
    input wire [        `HDFE_MAT_ENTRY_W-1:0] mat_rdata,
    input wire [                  NUM_ANT-1:0] m_lut_req_ready,
    input wire [                  NUM_ANT-1:0] m_lut_rsp_valid,
    input wire [ NUM_ANT*`HDFE_AXI_DATA_W-1:0] m_lut_rsp_rdata,
    input wire [                  NUM_ANT-1:0] m_lut_rsp_err
);

  // hardware reset in the first cycle, the engine reset free after it
  reg started = 1'b0;
  wire rst_n = started & engine_rst_n;

  always @(posedge clk) started <= 1'b1;

  wire                        mat_re;
  wire [`HDFE_MAT_ADDR_W-1:0] mat_raddr;
  wire [         NUM_ANT-1:0] m_lut_req_valid;
  wire                        m_lut_req_write;
  wire [                 8:0] m_lut_req_addr;
  wire [`HDFE_AXI_DATA_W-1:0] m_lut_req_wdata;
  wire [         NUM_ANT-1:0] flip_req;
  wire [                31:0] flip_epoch;
  wire                        flip_bank;
  wire                        done;
  wire                        built;
  wire                        stale;
  wire                        saturated;
  wire [                31:0] sat_count;
  wire [                31:0] cycles;
  wire                        busy;
  wire                        claim;

  hdfe_lut_builder #(
      .NUM_ANT (NUM_ANT),
      .NUM_LUT (NUM_LUT),
      .NUM_COEF(NUM_COEF)
  ) u_builder (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .start          (start),
      .ant            (ant),
      .tag_epoch      (tag_epoch),
      .tag_bank       (tag_bank),
      .scale          (scale),
      .mu             (mu),
      .sat_limit      (sat_limit),
      .coef_map       (coef_map),
      .epoch          (epoch),
      .act_bank       (act_bank),
      .mat_re         (mat_re),
      .mat_raddr      (mat_raddr),
      .mat_rdata      (mat_rdata),
      .m_lut_req_valid(m_lut_req_valid),
      .m_lut_req_ready(m_lut_req_ready),
      .m_lut_req_write(m_lut_req_write),
      .m_lut_req_addr (m_lut_req_addr),
      .m_lut_req_wdata(m_lut_req_wdata),
      .m_lut_rsp_valid(m_lut_rsp_valid),
      .m_lut_rsp_rdata(m_lut_rsp_rdata),
      .m_lut_rsp_err  (m_lut_rsp_err),
      .flip_req       (flip_req),
      .flip_epoch     (flip_epoch),
      .flip_bank      (flip_bank),
      .done           (done),
      .built          (built),
      .stale          (stale),
      .saturated      (saturated),
      .sat_count      (sat_count),
      .cycles         (cycles),
      .busy           (busy),
      .claim          (claim)
  );

  // start only while the builder is free
  always @* assume (!(start && busy));

`ifdef BUILDER_COVER
  // A fixed surrounding keeps the search short, because a build takes over
  // 200 cycles a LUT even with the datapath at its fastest.
  always @* begin
    if (started) begin
      assume (engine_rst_n && !abort);
      assume (start == (!busy && !(|flip_req)));
      assume (tag_epoch == 32'd0 && !tag_bank && sat_limit == 0 && &coef_map);
      assume (epoch == 0 && act_bank == 0);
      assume (&m_lut_req_ready && &m_lut_rsp_valid && m_lut_rsp_err == 0);
      assume (u_builder.pow_done && !u_builder.dp_busy);
    end
  end

  // flip request and a new start in the next cycle
  reg flip_seen_reg;
  reg restart_reg;

  always @(posedge clk) begin
    flip_seen_reg <= started & (|flip_req);
    restart_reg   <= flip_seen_reg & start;
  end

  always @* begin
    if (started) begin
      cover_flip: cover (|flip_req);
      cover_restart: cover (restart_reg && busy);
    end
  end
`elsif BUILDER_RELEASE
  // Every LUT port answers an accepted request within 8 cycles, the
  // accepted write of the bus port timing table.
  reg [NUM_ANT-1:0] waiting_reg;
  reg [3:0] age_reg[0:NUM_ANT-1];
  integer port;

  always @(posedge clk) begin
    for (port = 0; port < NUM_ANT; port = port + 1) begin
      if (!started) begin
        waiting_reg[port] <= 1'b0;
        age_reg[port]     <= 4'd0;
      end else if (m_lut_req_valid[port] && m_lut_req_ready[port]) begin
        waiting_reg[port] <= 1'b1;
        age_reg[port]     <= 4'd1;
      end else if (m_lut_rsp_valid[port]) begin
        waiting_reg[port] <= 1'b0;
      end else if (waiting_reg[port]) begin
        age_reg[port] <= age_reg[port] + 4'd1;
      end
    end
  end

  always @* begin
    for (port = 0; port < NUM_ANT; port = port + 1) begin
      assume (!waiting_reg[port] || age_reg[port] < 4'd8 || m_lut_rsp_valid[port]);
    end
  end

  // cycles that busy has stayed high since done
  localparam [2:0] RELEASE_LIMIT = 3'd7;
  reg [2:0] held_reg;

  always @(posedge clk) begin
    if (!started) held_reg <= 3'd0;
    else if (busy && (done || held_reg != 3'd0)) held_reg <= held_reg + {2'd0, held_reg != 3'd7};
    else held_reg <= 3'd0;
  end

  always @* if (started) busy_after_done: assert (!(busy && held_reg == RELEASE_LIMIT));
`else
  // LUT port requests taken and not yet answered
  reg [NUM_ANT-1:0] asked_reg;

  always @(posedge clk) begin
    if (!rst_n) asked_reg <= {NUM_ANT{1'b0}};
    else asked_reg <= (asked_reg & ~m_lut_rsp_valid) | (m_lut_req_valid & m_lut_req_ready);
  end

  // from done up to the next start
  reg ended_reg;

  always @(posedge clk) begin
    if (!rst_n || start) ended_reg <= 1'b0;
    else if (done) ended_reg <= 1'b1;
  end

  always @* begin
    ready_at_flip: assert (!(|flip_req) || !busy);
    ready_at_done: assert (!done || !busy || (stale && |asked_reg));
    if (rst_n) ready_after_done: assert (!ended_reg || !busy || |asked_reg);
  end

  // antennas whose epoch and live bank equal the flip tag
  reg [NUM_ANT-1:0] on_tag;
  integer slot;

  always @* begin
    for (slot = 0; slot < NUM_ANT; slot = slot + 1) begin
      on_tag[slot] = (epoch[slot*32+:32] == flip_epoch) && (act_bank[slot] == flip_bank);
    end
  end

  always @* begin
    flip_on_tag: assert ((flip_req & ~on_tag) == {NUM_ANT{1'b0}});
    built_with_flip: assert (!(done && built) || |flip_req);
  end
`endif

endmodule
