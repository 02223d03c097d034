`timescale 1ps / 1ps

module hdfe_tb_rfloop #(
    parameter int NUM_ANT = 4
) (
    input logic clk,
    input longint cycle,
    input logic [63:0] time_count,
    input logic [64*NUM_ANT-1:0] dac_tdata,
    input logic [NUM_ANT-1:0] dac_tvalid,
    input logic [NUM_ANT-1:0] dac_tready,
    input logic [1:0] obs_ant_sel,
    output bit enable,
    output logic [63:0] tdata,
    output logic tvalid,
    input logic tready
);

  localparam int LAGS = 4;
  localparam int ORDERS = 7;
  localparam int LINE_W = 8;
  localparam int LINE_LENGTH = 1 << LINE_W;
  localparam int RX_STREAM = 8;
  localparam real FULL_SCALE = 32768.0;
  localparam real PI = 3.141592653589793;

  // pa coefficients per antenna, [antenna][order][lag]
  real main_re[NUM_ANT][ORDERS][LAGS];
  real main_im[NUM_ANT][ORDERS][LAGS];
  real lagging_re[NUM_ANT][ORDERS][LAGS];
  real lagging_im[NUM_ANT][ORDERS][LAGS];
  real leading_re[NUM_ANT][ORDERS][LAGS];
  real leading_im[NUM_ANT][ORDERS][LAGS];
  real pa_noise[NUM_ANT];

  // receiver
  int rx_delay;
  real rx_tap[4];
  real rx_gain_re;
  real rx_gain_im;
  real rx_phase;
  real rx_noise;
  real rot_re;
  real rot_im;
  int seed;

  // pa input history per antenna, lag 0 first
  real hist_re[NUM_ANT][LAGS];
  real hist_im[NUM_ANT][LAGS];
  real line_re[LINE_LENGTH];
  real line_im[LINE_LENGTH];
  logic [LINE_W-1:0] line_head;

  int gap_left;
  int log_fd;

  function automatic logic [31:0] mix32(input logic [31:0] value);
    logic [31:0] h;
    h = value;
    h = h ^ (h >> 16);
    h = h * 32'h85eb_ca6b;
    h = h ^ (h >> 13);
    h = h * 32'hc2b2_ae35;
    h = h ^ (h >> 16);
    return h;
  endfunction

  // the index is taken modulo 2**32, as in the twin
  function automatic logic [31:0] hash32(input int source, input logic [31:0] index);
    logic [31:0] base;
    base = 32'(seed) * 32'hc2b2_ae3d + 32'(source) * 32'h85eb_ca77;
    return mix32(index * 32'h9e37_79b1 + base);
  endfunction

  // Box-Muller on two hashed draws, complex noise of total rms
  task automatic gaussian(input int source, input longint index, input real rms, output real re,
                          output real im);
    real first;
    real second;
    real radius;
    real angle;
    first = (real'(longint'({32'h0, hash32(source, 32'(2 * index))})) + 0.5) / 4294967296.0;
    second = (real'(longint'({32'h0, hash32(source, 32'(2 * index + 1))})) + 0.5) / 4294967296.0;
    radius = $sqrt(-2.0 * $ln(first)) * (rms / $sqrt(2.0));
    angle = 2.0 * PI * second;
    re = radius * $cos(angle);
    im = radius * $sin(angle);
  endtask

  function automatic real to_real(input logic [15:0] part);
    return real'($signed(part)) / FULL_SCALE;
  endfunction

  function automatic logic [15:0] quantize(input real value);
    real level;
    level = $floor(value * FULL_SCALE + 0.5);
    if (level > FULL_SCALE - 1.0) level = FULL_SCALE - 1.0;
    if (level < -FULL_SCALE) level = -FULL_SCALE;
    return 16'($rtoi(level));
  endfunction

  function automatic real power(input real base, input int order);
    real result;
    result = 1.0;
    for (int k = 0; k < order; k++) result = result * base;
    return result;
  endfunction

  // generalized memory polynomial on the history of one antenna
  task automatic pa_sample(input int ant, input longint index, output real re, output real im);
    real envelope [LAGS];
    real term;
    real noise_re;
    real noise_im;
    re = 0.0;
    im = 0.0;
    for (int lag = 0; lag < LAGS; lag++)
      envelope[lag] =
          $sqrt(hist_re[ant][lag] * hist_re[ant][lag] + hist_im[ant][lag] * hist_im[ant][lag]);
    for (int order = 0; order < ORDERS; order++) begin
      for (int lag = 0; lag < LAGS; lag++) begin
        term = power(envelope[lag], order);
        re += main_re[ant][order][lag] * hist_re[ant][lag] * term -
            main_im[ant][order][lag] * hist_im[ant][lag] * term;
        im += main_re[ant][order][lag] * hist_im[ant][lag] * term +
            main_im[ant][order][lag] * hist_re[ant][lag] * term;
        if (order == 0) continue;
        if (lag < LAGS - 1) begin
          term = power(envelope[lag+1], order);
          re += lagging_re[ant][order][lag] * hist_re[ant][lag] * term -
              lagging_im[ant][order][lag] * hist_im[ant][lag] * term;
          im += lagging_re[ant][order][lag] * hist_im[ant][lag] * term +
              lagging_im[ant][order][lag] * hist_re[ant][lag] * term;
        end
        if (lag > 0) begin
          term = power(envelope[lag-1], order);
          re += leading_re[ant][order][lag] * hist_re[ant][lag] * term -
              leading_im[ant][order][lag] * hist_im[ant][lag] * term;
          im += leading_re[ant][order][lag] * hist_im[ant][lag] * term +
              leading_im[ant][order][lag] * hist_re[ant][lag] * term;
        end
      end
    end
    if (pa_noise[ant] > 0.0) begin
      gaussian(ant, index, pa_noise[ant], noise_re, noise_im);
      re += noise_re;
      im += noise_im;
    end
  endtask

  // integer delay, interpolator, rotation, noise and quantization
  task automatic rx_sample(input real re, input real im, input longint index,
                           output logic [31:0] word);
    real filtered_re;
    real filtered_im;
    real out_re;
    real out_im;
    real noise_re;
    real noise_im;
    logic [LINE_W-1:0] slot;
    line_head = line_head + 1'b1;
    line_re[line_head] = re;
    line_im[line_head] = im;
    filtered_re = 0.0;
    filtered_im = 0.0;
    for (int tap = 0; tap < 4; tap++) begin
      slot = line_head - LINE_W'(rx_delay) - LINE_W'(tap);
      filtered_re += rx_tap[tap] * line_re[slot];
      filtered_im += rx_tap[tap] * line_im[slot];
    end
    out_re = rot_re * filtered_re - rot_im * filtered_im;
    out_im = rot_re * filtered_im + rot_im * filtered_re;
    if (rx_noise > 0.0) begin
      gaussian(RX_STREAM, index, rx_noise, noise_re, noise_im);
      out_re += noise_re;
      out_im += noise_im;
    end
    word = {quantize(out_im), quantize(out_re)};
  endtask

  // the PA lines of a file apply to antennas first to last
  task automatic read_params(input string path, input int first = 0, input int last = NUM_ANT - 1,
                             input bit pa_only = 1'b0);
    int fd;
    string line;
    string key;
    int order;
    int lag;
    real re;
    real im;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "rfloop: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "%s", key) != 1) continue;
      if (pa_only && !(key inside {"main", "lagging", "leading", "pa_noise"}))
        $fatal(1, "rfloop: %s holds '%s', only PA lines are taken", path, key);
      case (key)
        "seed": void'($sscanf(line, "%s %d", key, seed));
        "main", "lagging", "leading": begin
          if ($sscanf(
                  line, "%s %d %d %f %f", key, order, lag, re, im
              ) != 5 || order >= ORDERS || lag >= LAGS)
            $fatal(1, "rfloop: bad line '%s'", line);
          for (int a = first; a <= last; a++)
          if (key == "main") begin
            main_re[a][order][lag] = re;
            main_im[a][order][lag] = im;
          end else if (key == "lagging") begin
            lagging_re[a][order][lag] = re;
            lagging_im[a][order][lag] = im;
          end else begin
            leading_re[a][order][lag] = re;
            leading_im[a][order][lag] = im;
          end
        end
        "pa_noise": begin
          void'($sscanf(line, "%s %f", key, re));
          for (int a = first; a <= last; a++) pa_noise[a] = re;
        end
        "rx_delay": void'($sscanf(line, "%s %d", key, rx_delay));
        "rx_tap": begin
          if ($sscanf(line, "%s %d %f", key, order, re) != 3 || order > 3)
            $fatal(1, "rfloop: bad line '%s'", line);
          rx_tap[order] = re;
        end
        "rx_gain": void'($sscanf(line, "%s %f %f", key, rx_gain_re, rx_gain_im));
        "rx_phase": void'($sscanf(line, "%s %f", key, rx_phase));
        "rx_noise": void'($sscanf(line, "%s %f", key, rx_noise));
        default: $fatal(1, "rfloop: unknown key '%s'", key);
      endcase
    end
    $fclose(fd);
    if (rx_delay < 0 || rx_delay > LINE_LENGTH - 8) $fatal(1, "rfloop: delay %0d", rx_delay);
  endtask

  // no beats for the given number of cycles
  task automatic drop(input int cycles);
    gap_left = cycles;
  endtask

  // replaces the PA of one antenna, from the next sample on
  task automatic load_pa(input int ant, input string path);
    for (int order = 0; order < ORDERS; order++)
    for (int lag = 0; lag < LAGS; lag++) begin
      main_re[ant][order][lag] = 0.0;
      main_im[ant][order][lag] = 0.0;
      lagging_re[ant][order][lag] = 0.0;
      lagging_im[ant][order][lag] = 0.0;
      leading_re[ant][order][lag] = 0.0;
      leading_im[ant][order][lag] = 0.0;
    end
    pa_noise[ant] = 0.0;
    read_params(path, ant, ant, 1'b1);
  endtask

  initial begin
    string name;
    foreach (main_re[a, order, lag]) begin
      main_re[a][order][lag] = 0.0;
      main_im[a][order][lag] = 0.0;
      lagging_re[a][order][lag] = 0.0;
      lagging_im[a][order][lag] = 0.0;
      leading_re[a][order][lag] = 0.0;
      leading_im[a][order][lag] = 0.0;
    end
    foreach (hist_re[a, lag]) begin
      hist_re[a][lag] = 0.0;
      hist_im[a][lag] = 0.0;
    end
    foreach (line_re[i]) begin
      line_re[i] = 0.0;
      line_im[i] = 0.0;
    end
    foreach (rx_tap[i]) rx_tap[i] = 0.0;
    foreach (pa_noise[a]) pa_noise[a] = 0.0;
    rx_noise = 0.0;
    rx_delay = 0;
    rx_gain_re = 1.0;
    rx_gain_im = 0.0;
    rx_phase = 0.0;
    seed = 1;
    line_head = '0;
    gap_left = 0;
    log_fd = 0;
    tdata = '0;
    tvalid = 1'b0;
    enable = $value$plusargs("RFLOOP=%s", name);
    if (enable) begin
      read_params(name);
      // +RFLOOP_PA<a> gives antenna a a PA of its own
      for (int a = 0; a < NUM_ANT; a++)
      if ($value$plusargs($sformatf("RFLOOP_PA%0d=%%s", a), name)) load_pa(a, name);
      rot_re = rx_gain_re * $cos(rx_phase) - rx_gain_im * $sin(rx_phase);
      rot_im = rx_gain_re * $sin(rx_phase) + rx_gain_im * $cos(rx_phase);
      if ($value$plusargs("RFLOG=%s", name)) begin
        log_fd = $fopen(name, "w");
        if (log_fd == 0) $fatal(1, "rfloop: cannot open %s", name);
      end
    end
  end

  initial begin
    logic [63:0] in_beat[NUM_ANT];
    logic [63:0] out_beat;
    logic [31:0] word;
    real re;
    real im;
    int sel;
    forever begin
      @(posedge clk);
      if (enable) begin
        sel = int'(obs_ant_sel);
        out_beat = '0;
        for (int a = 0; a < NUM_ANT; a++) begin
          in_beat[a] = '0;
          if (dac_tvalid[a] === 1'b1 && dac_tready[a] === 1'b1) in_beat[a] = dac_tdata[64*a+:64];
          for (int half = 0; half < 2; half++) begin
            for (int lag = LAGS - 1; lag > 0; lag--) begin
              hist_re[a][lag] = hist_re[a][lag-1];
              hist_im[a][lag] = hist_im[a][lag-1];
            end
            hist_re[a][0] = to_real(in_beat[a][32*half+:16]);
            hist_im[a][0] = to_real(in_beat[a][32*half+16+:16]);
            // only the selected antenna reaches the receiver, and the noise
            // is a function of the sample index, so the others are skipped
            if (a == sel) begin
              pa_sample(a, 2 * cycle + longint'(half), re, im);
              rx_sample(re, im, 2 * cycle + longint'(half), word);
              out_beat[32*half+:32] = word;
            end
          end
        end
        if (sel >= NUM_ANT)
          for (int half = 0; half < 2; half++) begin
            rx_sample(0.0, 0.0, 2 * cycle + longint'(half), word);
            out_beat[32*half+:32] = word;
          end
        if (log_fd != 0)
          $fdisplay(
              log_fd,
              "%0d %016h %0d %016h %016h %0d",
              cycle,
              time_count,
              sel,
              sel < NUM_ANT ? in_beat[sel] : 64'h0,
              tdata,
              tvalid && tready === 1'b1
          );
        // a beat that is offered stays until taken, so the pair made meanwhile is lost
        if (!(tvalid && tready !== 1'b1)) begin
          tdata  <= out_beat;
          tvalid <= gap_left == 0;
          if (gap_left > 0) gap_left--;
        end
      end
    end
  end

  final if (log_fd != 0) $fclose(log_fd);

endmodule
