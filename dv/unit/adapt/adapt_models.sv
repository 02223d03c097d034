// Behavioral stand-ins for the engine units, used only by tb_adapt.

module hdfe_align (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         abort,
    input  logic         start,
    output logic         done,
    output logic         fail,
    output logic         cap_rd_en,
    output logic [ 32:0] cap_rd_addr,
    input  logic [767:0] cap_rd_data,
    input  logic         pass_req,
    output logic         str_valid,
    output logic [ 35:0] str_z,
    output logic [ 31:0] str_u,
    output logic         str_last,
    output logic [  7:0] lag,
    output logic [ 31:0] frac,
    output logic [ 31:0] gain_i,
    output logic [ 31:0] gain_q,
    output logic [ 31:0] err,
    output logic [ 31:0] z_peak
);
  int busy_left = 0;
  bit aligning = 0;
  bit streaming = 0;
  int stream_left = 0;
  bit fail_next = 0;
  int fail_pct = 0;
  int stream_len = 64;
  int run = 0;

  initial begin
    void'($value$plusargs("ALIGN_FAIL_PCT=%d", fail_pct));
    void'($value$plusargs("STREAM_LEN=%d", stream_len));
  end

  always @(posedge clk) begin
    done <= 1'b0;
    fail <= 1'b0;
    cap_rd_en <= 1'b0;
    str_valid <= 1'b0;
    str_last <= 1'b0;
    if (!rst_n || abort) begin
      aligning  <= 0;
      streaming <= 0;
    end else begin
      if (start) begin
        aligning <= 1;
        busy_left <= 40 + $urandom_range(200);
        fail_next <= $urandom_range(99) < fail_pct;
        run <= run + 1;
      end else if (aligning) begin
        if ($urandom_range(1) == 0) begin
          cap_rd_en   <= 1'b1;
          cap_rd_addr <= {11'($urandom), 11'($urandom), 11'($urandom)};
        end
        busy_left <= busy_left - 1;
        if (busy_left == 0) begin
          aligning <= 0;
          done <= !fail_next;
          fail <= fail_next;
          lag <= 8'($urandom);
          frac <= $urandom;
          gain_i <= $urandom;
          gain_q <= $urandom;
          err <= $urandom;
          z_peak <= $urandom;
        end
      end
      if (pass_req) begin
        streaming   <= 1;
        stream_left <= stream_len;
      end else if (streaming && $urandom_range(3) != 0) begin
        str_valid   <= 1'b1;
        str_z       <= 36'($urandom);
        str_u       <= $urandom;
        str_last    <= stream_left == 1;
        stream_left <= stream_left - 1;
        if (stream_left == 1) streaming <= 0;
      end
    end
  end
endmodule

module hdfe_ne_accum #(
    parameter int NUM_COEF  = 40,
    parameter int NUM_LUT   = 12,
    parameter int NUM_LANES = 64
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  abort,
    input  logic                  start,
    output logic                  done,
    input  logic [NUM_COEF*7-1:0] coef_map,
    input  logic [ NUM_LUT*6-1:0] dpd_delay,
    input  logic [          31:0] z_peak,
    output logic                  pass_req,
    input  logic                  str_valid,
    input  logic [          35:0] str_z,
    input  logic [          31:0] str_u,
    input  logic                  str_last,
    output logic                  mat_we,
    output logic [          10:0] mat_waddr,
    output logic [          63:0] mat_wdata,
    output logic [           7:0] passes,
    output logic [          31:0] cycles,
    output logic [          31:0] valid_count
);
  typedef enum int {
    IDLE,
    ASK,
    WAIT,
    WRITE
  } state_t;
  state_t state = IDLE;
  int passes_left;
  int write_index;
  int write_count;
  int tail = 0;
  int unsigned run_tag;
  int cycle_count;
  int valid_seen;
  int pass_count;

  // After an abort the model keeps writing for a few cycles, so the
  // controller's write gating is exercised.
  always @(posedge clk) begin
    pass_req <= 1'b0;
    done <= 1'b0;
    mat_we <= 1'b0;
    if (!rst_n) begin
      state <= IDLE;
      tail  <= 0;
    end else begin
      if (state != IDLE) cycle_count <= cycle_count + 1;
      if (str_valid) valid_seen <= valid_seen + 1;
      if (abort) begin
        state <= IDLE;
        tail  <= 3;
      end else if (tail > 0) begin
        tail <= tail - 1;
        mat_we <= 1'b1;
        mat_waddr <= 11'($urandom_range(1087));
        mat_wdata <= {$urandom, $urandom};
      end
      if (!abort) begin
        case (state)
          IDLE:
          if (start) begin
            state <= ASK;
            passes_left <= 1 + $urandom_range(2);
            run_tag <= $urandom;
            write_index <= 0;
            write_count <= 16 + $urandom_range(48);
            cycle_count <= 1;
            valid_seen <= 0;
            pass_count <= 0;
          end
          ASK: begin
            pass_req <= 1'b1;
            state <= WAIT;
          end
          WAIT:
          if (str_valid && str_last) begin
            pass_count <= pass_count + 1;
            passes_left <= passes_left - 1;
            state <= passes_left == 1 ? WRITE : ASK;
          end
          WRITE: begin
            mat_we <= 1'b1;
            mat_waddr <= 11'(write_index * 37 % 1024);
            mat_wdata <= {run_tag, 32'(write_index)};
            write_index <= write_index + 1;
            if (write_index == write_count - 1) begin
              state <= IDLE;
              done <= 1'b1;
              passes <= 8'(pass_count);
              cycles <= cycle_count;
              valid_count <= valid_seen;
            end
          end
        endcase
      end
    end
  end
endmodule

module hdfe_solver #(
    parameter int NUM_COEF = 40
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        abort,
    input  logic        start,
    output logic        done,
    output logic        refused,
    output logic [ 3:0] reason,
    input  logic [31:0] delta,
    input  logic [31:0] pivot,
    input  logic [31:0] min_energy,
    input  logic [15:0] min_valid,
    output logic        mat_re,
    output logic [10:0] mat_raddr,
    input  logic [63:0] mat_rdata,
    output logic        mat_we,
    output logic [10:0] mat_waddr,
    output logic [63:0] mat_wdata,
    output logic [31:0] cycles
);
  bit busy = 0;
  int left;
  int coef;
  bit refuse_next;
  int refuse_pct = 20;

  initial void'($value$plusargs("REFUSE_PCT=%d", refuse_pct));

  always @(posedge clk) begin
    done   <= 1'b0;
    mat_re <= 1'b0;
    mat_we <= 1'b0;
    if (!rst_n || abort) begin
      busy <= 0;
    end else if (start) begin
      busy <= 1;
      left <= 20 + $urandom_range(100);
      coef <= 0;
      refuse_next <= $urandom_range(99) < refuse_pct;
    end else if (busy) begin
      mat_re <= 1'b1;
      mat_raddr <= 11'($urandom_range(1023));
      if (!refuse_next && left < NUM_COEF) begin
        mat_we <= 1'b1;
        mat_waddr <= 11'(1024 + coef);
        mat_wdata <= {$urandom, $urandom};
        coef <= coef + 1;
      end
      left <= left - 1;
      if (left == 0) begin
        busy <= 0;
        done <= 1'b1;
        refused <= refuse_next;
        reason <= refuse_next ? 4'($urandom_range(1, 15)) : 4'd0;
        cycles <= $urandom;
      end
    end
  end
endmodule

// reads the coefficients and ends every build as stale, so no flip is requested
module hdfe_lut_builder #(
    parameter int NUM_ANT  = 4,
    parameter int NUM_LUT  = 12,
    parameter int NUM_COEF = 40
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      abort,
    input  logic                      start,
    input  logic [               1:0] ant,
    input  logic [              31:0] tag_epoch,
    input  logic                      tag_bank,
    input  logic [              15:0] scale,
    input  logic [              15:0] mu,
    input  logic [              15:0] sat_limit,
    input  logic [    NUM_COEF*7-1:0] coef_map,
    input  logic [    NUM_ANT*32-1:0] epoch,
    input  logic [       NUM_ANT-1:0] act_bank,
    output logic                      mat_re,
    output logic [              10:0] mat_raddr,
    input  logic [              63:0] mat_rdata,
    output logic [       NUM_ANT-1:0] m_lut_req_valid,
    input  logic [       NUM_ANT-1:0] m_lut_req_ready,
    output logic                      m_lut_req_write,
    output logic [               8:0] m_lut_req_addr,
    output logic [             127:0] m_lut_req_wdata,
    input  logic [       NUM_ANT-1:0] m_lut_rsp_valid,
    input  logic [   NUM_ANT*128-1:0] m_lut_rsp_rdata,
    input  logic [       NUM_ANT-1:0] m_lut_rsp_err,
    output logic [       NUM_ANT-1:0] flip_req,
    output logic [              31:0] flip_epoch,
    output logic                      flip_bank,
    output logic                      done,
    output logic                      built,
    output logic                      stale,
    output logic                      saturated,
    output logic [              31:0] sat_count,
    output logic [              31:0] cycles,
    output logic                      busy,
    output logic                      claim
);
  int left = -1;

  assign m_lut_req_valid = '0;
  assign m_lut_req_write = 1'b0;
  assign m_lut_req_addr = '0;
  assign m_lut_req_wdata = '0;
  assign flip_req = '0;
  assign flip_epoch = '0;
  assign flip_bank = 1'b0;
  assign claim = 1'b0;
  assign busy = left >= 0;

  always @(posedge clk) begin
    done   <= 1'b0;
    mat_re <= 1'b0;
    if (!rst_n || abort) begin
      left <= -1;
    end else if (start) begin
      left <= 10 + $urandom_range(40);
    end else if (left > 0) begin
      left <= left - 1;
      mat_re <= 1'b1;
      mat_raddr <= 11'(1024 + $urandom_range(NUM_COEF - 1));
    end else if (left == 0) begin
      left <= -1;
      done <= 1'b1;
      built <= 1'b0;
      stale <= 1'b1;
      saturated <= 1'b0;
      sat_count <= 32'($urandom_range(3));
      cycles <= $urandom;
    end
  end
endmodule
