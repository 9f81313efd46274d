// =============================================================================
// cpd_fpc_plant.sv : mirror, spot and detector model of the closed loop
// =============================================================================

module cpd_fpc_plant
  import cpd_fpc_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_fsm_valid,
    input  logic [DRIVE_W-1:0] i_fsm_x,
    input  logic [DRIVE_W-1:0] i_fsm_y,
    output int                 o_errors
);

  localparam int MAX_ORDER = 8;
  localparam real LSB_PER_SIGMA = 256.0;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  int     order;
  real    ad         [MAX_ORDER] [MAX_ORDER];
  real    bd         [MAX_ORDER];
  real    c_row      [MAX_ORDER];
  real    signal;
  real    background;
  real    electronic;
  bit     shot;
  real    window;
  bit     dac_offset;
  int     noise_fd;
  int     dist_fd;
  int     log_fd;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  real    state_x    [MAX_ORDER];
  real    state_y    [MAX_ORDER];
  real    mirror_x;
  real    mirror_y;
  real    dist_x;
  real    dist_y;
  real    spot_x;
  real    spot_y;
  int     drive_x;
  int     drive_y;
  longint updates;
  longint samples;

  // Per update record of the spot, kept for the target measurements
  real    spot_log_x [        $];
  real    spot_log_y [        $];
  real    dist_log_x [        $];
  real    dist_log_y [        $];

  initial begin
    order      = 0;
    signal     = 100000.0;
    background = 200.0;
    electronic = 20.0;
    shot       = 1'b1;
    window     = 0.0;
    dac_offset = 1'b0;
    noise_fd   = 0;
    dist_fd    = 0;
    log_fd     = 0;
    o_errors   = 0;
    clear();
  end

  // ---------------------------------------------------------------------------
  // Normal distribution
  // ---------------------------------------------------------------------------
  // Hart's rational approximation as given by West, accurate to about 1e-14
  // over the whole axis, because $erf is not a Verilog system function.
  function automatic real phi(input real x);
    real ax;
    real e;
    real num;
    real den;
    real p;
    ax = (x < 0.0) ? -x : x;
    if (ax > 37.0) begin
      p = 0.0;
    end else begin
      e = $exp(-ax * ax / 2.0);
      if (ax < 7.07106781186547) begin
        num = 3.52624965998911e-02 * ax + 0.700383064443688;
        num = num * ax + 6.37396220353165;
        num = num * ax + 33.912866078383;
        num = num * ax + 112.079291497871;
        num = num * ax + 221.213596169931;
        num = num * ax + 220.206867912376;
        den = 8.83883476483184e-02 * ax + 1.75566716318264;
        den = den * ax + 16.064177579207;
        den = den * ax + 86.7807322029461;
        den = den * ax + 296.564248779674;
        den = den * ax + 637.333633378831;
        den = den * ax + 793.826512519948;
        den = den * ax + 440.413735824752;
        p   = e * num / den;
      end else begin
        den = ax + 0.65;
        den = ax + 4.0 / den;
        den = ax + 3.0 / den;
        den = ax + 2.0 / den;
        den = ax + 1.0 / den;
        p   = e / den / 2.506628274631;
      end
    end
    return (x > 0.0) ? 1.0 - p : p;
  endfunction

  // Values from -12 to +12 sigma for the check against SciPy
  function automatic void dump_phi(input string path);
    int  fd;
    real x;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    for (int i = -24000; i <= 24000; i++) begin
      x = real'(i) / 2000.0;
      $fdisplay(fd, "%.17g %.17g", x, phi(x));
    end
    $fclose(fd);
  endfunction

  // Share of the spot on the positive and negative half of one axis. With a
  // window the detector ends at +-window sigma, so a spot far off the center
  // gives little light.
  function automatic void halves(input real position, output real positive, output real negative);
    if (window <= 0.0) begin
      positive = phi(position);
      negative = 1.0 - positive;
    end else begin
      positive = phi(window - position) - phi(-position);
      negative = phi(-position) - phi(-window - position);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Loading
  // ---------------------------------------------------------------------------
  function automatic void error(input string text);
    $display("PLANT ERROR: %s", text);
    o_errors++;
  endfunction

  function automatic void load_matrices(input string path);
    int fd;
    int fields;
    string key;
    real value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("cannot open plant file %s", path));
      return;
    end
    order = 0;
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      if (key == "order") begin
        fields = $fscanf(fd, "%d", order);
        if (order < 1 || order > MAX_ORDER) begin
          error($sformatf("plant order %0d", order));
          order = 0;
        end
      end else if (key == "ad") begin
        for (int row = 0; row < order; row++)
        for (int col = 0; col < order; col++) begin
          fields = $fscanf(fd, "%f", value);
          ad[row][col] = value;
        end
      end else if (key == "bd") begin
        for (int row = 0; row < order; row++) begin
          fields  = $fscanf(fd, "%f", value);
          bd[row] = value;
        end
      end else if (key == "c") begin
        for (int col = 0; col < order; col++) begin
          fields = $fscanf(fd, "%f", value);
          c_row[col] = value;
        end
      end else begin
        error($sformatf("unknown plant key %s", key));
        break;
      end
    end
    $fclose(fd);
    if (order == 0) error("plant file gives no order");
  endfunction

  function automatic void open_noise(input string path);
    noise_fd = $fopen(path, "r");
    if (noise_fd == 0) error($sformatf("cannot open noise file %s", path));
  endfunction

  function automatic void open_disturbance(input string path);
    dist_fd = $fopen(path, "r");
    if (dist_fd == 0) error($sformatf("cannot open disturbance file %s", path));
  endfunction

  function automatic void open_log(input string path);
    log_fd = $fopen(path, "w");
    if (log_fd == 0) error($sformatf("cannot open plant log %s", path));
  endfunction

  function automatic void close_log();
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
  endfunction

  function automatic void clear();
    for (int i = 0; i < MAX_ORDER; i++) begin
      state_x[i] = 0.0;
      state_y[i] = 0.0;
    end
    mirror_x = 0.0;
    mirror_y = 0.0;
    dist_x   = 0.0;
    dist_y   = 0.0;
    spot_x   = 0.0;
    spot_y   = 0.0;
    drive_x  = 0;
    drive_y  = 0;
    updates  = 0;
    samples  = 0;
    spot_log_x.delete();
    spot_log_y.delete();
    dist_log_x.delete();
    dist_log_y.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Drive words
  // ---------------------------------------------------------------------------
  function automatic int to_signed(input logic [DRIVE_W-1:0] word);
    logic [DRIVE_W-1:0] twos;
    twos = dac_offset ? {~word[DRIVE_W-1], word[DRIVE_W-2:0]} : word;
    return int'($signed(twos));
  endfunction

  always @(posedge i_clk) begin
    if (i_fsm_valid) begin
      drive_x = to_signed(i_fsm_x);
      drive_y = to_signed(i_fsm_y);
    end
  end

  // ---------------------------------------------------------------------------
  // One update
  // ---------------------------------------------------------------------------
  // The spot of an update sees the deflection at its start, and the last
  // drive word issued is held over the update, so the word of update n moves
  // the spot of update n + 2.
  function automatic void step_mirror(inout real state[MAX_ORDER], input int drive,
                                      output real angle);
    real next[MAX_ORDER];
    angle = 0.0;
    for (int row = 0; row < order; row++) begin
      angle += c_row[row] * state[row];
      next[row] = bd[row] * real'(drive);
      for (int col = 0; col < order; col++) next[row] += ad[row][col] * state[col];
    end
    for (int row = 0; row < order; row++) state[row] = next[row];
  endfunction

  function automatic void next_update();
    int fields;
    step_mirror(state_x, drive_x, mirror_x);
    step_mirror(state_y, drive_y, mirror_y);
    if (dist_fd != 0) begin
      fields = $fscanf(dist_fd, "%f %f", dist_x, dist_y);
      if (fields != 2) begin
        error($sformatf("disturbance file ends at update %0d", updates));
        $fclose(dist_fd);
        dist_fd = 0;
      end
    end
    spot_x = mirror_x / LSB_PER_SIGMA + dist_x;
    spot_y = mirror_y / LSB_PER_SIGMA + dist_y;
    spot_log_x.push_back(spot_x);
    spot_log_y.push_back(spot_y);
    dist_log_x.push_back(dist_x);
    dist_log_y.push_back(dist_y);
    if (log_fd != 0)
      $fdisplay(
          log_fd,
          "%0d %0d %0d %.6f %.6f %.6f %.6f",
          updates,
          drive_x,
          drive_y,
          mirror_x,
          mirror_y,
          spot_x,
          spot_y
      );
    updates++;
  endfunction

  // ---------------------------------------------------------------------------
  // One sample
  // ---------------------------------------------------------------------------
  function automatic logic [SAMPLE_W-1:0] intensity(input real share, input real normal);
    real mean;
    real value;
    mean  = signal * share + background;
    value = mean + normal * $sqrt((shot ? mean : 0.0) + electronic * electronic);
    value = (value < 0.0) ? 0.0 : value;
    value = $floor(value + 0.5);
    if (value > 65535.0) value = 65535.0;
    return SAMPLE_W'(longint'(value));
  endfunction

  function automatic void sample (input bit first, output logic [SAMPLE_W-1:0] a,
                                  output logic [SAMPLE_W-1:0] b, output logic [SAMPLE_W-1:0] c,
                                  output logic [SAMPLE_W-1:0] d);
    real right;
    real left;
    real up;
    real down;
    real normal [4];
    int  fields;
    if (order == 0) begin
      error("sample asked of a plant with no matrices");
      order = -1;
    end
    if (first && order > 0) next_update();
    for (int q = 0; q < 4; q++) normal[q] = 0.0;
    if (noise_fd != 0) begin
      fields = $fscanf(noise_fd, "%f %f %f %f", normal[0], normal[1], normal[2], normal[3]);
      if (fields != 4) begin
        error($sformatf("noise file ends at sample %0d", samples));
        $fclose(noise_fd);
        noise_fd = 0;
      end
    end
    halves(spot_x, right, left);
    halves(spot_y, up, down);
    a = intensity(right * up, normal[0]);
    b = intensity(left * up, normal[1]);
    c = intensity(left * down, normal[2]);
    d = intensity(right * down, normal[3]);
    samples++;
  endfunction

  // ---------------------------------------------------------------------------
  // Amplitude at one frequency
  // ---------------------------------------------------------------------------
  // Single-bin DFT over updates first .. first + count - 1, with frequency
  // in cycles per update. Axis 0 is X. Residual selects the spot, otherwise
  // the disturbance.
  function automatic real amplitude(input bit axis, input bit residual, input longint first,
                                    input longint count, input real cycles_per_update);
    real re;
    real im;
    real value;
    real angle;
    re = 0.0;
    im = 0.0;
    for (longint k = first; k < first + count; k++) begin
      if (residual) value = axis ? spot_log_y[k] : spot_log_x[k];
      else value = axis ? dist_log_y[k] : dist_log_x[k];
      angle = 2.0 * 3.14159265358979323846 * cycles_per_update * real'(k);
      re += value * $cos(angle);
      im -= value * $sin(angle);
    end
    return 2.0 * $sqrt(re * re + im * im) / real'(count);
  endfunction

endmodule
