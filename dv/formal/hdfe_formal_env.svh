  // hardware reset in the first cycle only
  reg started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) started <= 1'b1;

  wire        accept_sos = accept & sos;
  wire        eng_flip_done;
  wire        eng_flip_refused;
  wire        land_tok;
  wire        land_flip;
  wire        land_copy;
  wire        act_bank;
  wire        eng_owner;
  wire        sw_busy;
  wire        sw_flip_busy;
  wire [31:0] epoch;
  wire [31:0] commit_status;
  wire        ev_reject;
  wire        ev_landed;
  wire        ev_flipref;
  reg         exit_tok;
  reg         exit_flip;

  hdfe_commit_engine u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .path_rst_n      (path_rst_n),
      .time_count      (time_count),
      .req_valid       (req_valid),
      .req_mode        (req_mode),
      .req_flip        (req_flip),
      .req_tag         (req_tag),
      .req_cancel      (req_cancel),
      .adapt_en_req    (adapt_en_req),
      .eng_idle        (eng_idle),
      .eng_flip_req    (eng_flip_req),
      .eng_flip_epoch  (eng_flip_epoch),
      .eng_flip_bank   (eng_flip_bank),
      .eng_flip_done   (eng_flip_done),
      .eng_flip_refused(eng_flip_refused),
      .accept          (accept),
      .accept_sos      (accept_sos),
      .land_tok        (land_tok),
      .land_flip       (land_flip),
      .exit_tok        (exit_tok),
      .exit_flip       (exit_flip),
      .lut_busy        (lut_busy),
      .land_copy       (land_copy),
      .act_bank        (act_bank),
      .eng_owner       (eng_owner),
      .sw_busy         (sw_busy),
      .sw_flip_busy    (sw_flip_busy),
      .epoch           (epoch),
      .commit_status   (commit_status),
      .ev_reject       (ev_reject),
      .ev_landed       (ev_landed),
      .ev_flipref      (ev_flipref)
  );

  wire                    pending = commit_status[`HDFE_CS_PENDING_BIT];
  wire                    flight = commit_status[`HDFE_CS_FLIGHT_BIT];
  wire                    eng_pending = commit_status[`HDFE_CS_EPEND_BIT];
  wire                    eng_flight = commit_status[`HDFE_CS_EFLIGHT_BIT];
  wire [`HDFE_MODE_W-1:0] mode = commit_status[`HDFE_CS_MODE_LSB+:`HDFE_MODE_W];

  // register file rules
  always @* begin
    if (req_valid) begin
      assume (req_mode != 2'd3);
      assume (!req_cancel);
      assume (!(req_flip && eng_owner));
`ifndef HDFE_FORMAL_PORT_BUSY
      assume (!(req_flip && lut_busy));
`endif
    end
  end

  // The time count starts near zero and never wraps in service, so the proof
  // keeps it below 2^63 to leave out the wrap.
  always @* assume (!time_count[TIME_W-1]);

  // path model
  // Marked samples leave in order, at least one cycle after they enter, and
  // a path reset empties the path.
  reg  [QUEUE-1:0] q_tok;
  reg  [QUEUE-1:0] q_flip;
  reg  [QUEUE-1:0] q_forced;
  reg  [QUEUE-1:0] q_sw;
  reg  [QUEUE-1:0] q_eng;
  reg  [      1:0] q_count;
  reg              forced_wait;
  reg              overflow;
