// =============================================================================
// cpd_fpc_qd_driver.sv : quadrant detector sample driver
// =============================================================================

module cpd_fpc_qd_driver
  import cpd_fpc_pkg::*;
(
    input  logic                  i_clk,
    input  longint                i_cycle,
    input  logic                  i_fsm_valid,
    input  logic   [ DRIVE_W-1:0] i_fsm_x,
    input  logic   [ DRIVE_W-1:0] i_fsm_y,
    output logic                  o_qd_valid,
    output logic   [SAMPLE_W-1:0] o_qd_a,
    output logic   [SAMPLE_W-1:0] o_qd_b,
    output logic   [SAMPLE_W-1:0] o_qd_c,
    output logic   [SAMPLE_W-1:0] o_qd_d
);

  // ---------------------------------------------------------------------------
  // Sample queue
  // ---------------------------------------------------------------------------
  // A segment is count samples of one value, count empty slots, or count
  // samples from the plant.
  typedef enum int {
    SEG_CONST,
    SEG_GAP,
    SEG_PLANT
  } segment_kind_e;

  typedef struct {
    segment_kind_e       kind;
    longint              count;
    logic [SAMPLE_W-1:0] value[4];
  } segment_t;

  // A completed update as the driver counted it
  typedef struct {
    longint last_cycle;
    longint sums[4];
  } update_t;

  segment_t segments     [$];
  update_t  updates      [$];
  longint   interval;
  longint   next_cycle;
  int       spu;
  int       in_update;
  longint   sums         [4];
  longint   samples_sent;
  bit       keep_updates;
  int       errors;
  int       plant_errors;

  initial begin
    o_qd_valid   = 1'b0;
    o_qd_a       = '0;
    o_qd_b       = '0;
    o_qd_c       = '0;
    o_qd_d       = '0;
    interval     = 128;
    next_cycle   = 0;
    spu          = 1;
    in_update    = 0;
    samples_sent = 0;
    keep_updates = 1'b0;
    errors       = 0;
    for (int q = 0; q < 4; q++) sums[q] = 0;
  end

  cpd_fpc_plant u_plant (
      .i_clk      (i_clk),
      .i_fsm_valid(i_fsm_valid),
      .i_fsm_x    (i_fsm_x),
      .i_fsm_y    (i_fsm_y),
      .o_errors   (plant_errors)
  );

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  function automatic void push(input segment_kind_e kind, input longint count,
                               input logic [SAMPLE_W-1:0] a = '0, input logic [SAMPLE_W-1:0] b = '0,
                               input logic [SAMPLE_W-1:0] c = '0,
                               input logic [SAMPLE_W-1:0] d = '0);
    segment_t segment;
    if (count <= 0) return;
    segment.kind     = kind;
    segment.count    = count;
    segment.value[0] = a;
    segment.value[1] = b;
    segment.value[2] = c;
    segment.value[3] = d;
    if (segments.size() == 0 && next_cycle <= i_cycle) next_cycle = i_cycle;
    segments.push_back(segment);
  endfunction

  // Lines of a sample file are "a b c d count" or "gap count"
  function automatic void push_file(input string path);
    int     fd;
    int     fields;
    string  word;
    longint count;
    int     value  [4];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("QD ERROR: cannot open sample file %s", path);
      errors++;
      return;
    end
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      if (word == "gap") begin
        fields = $fscanf(fd, "%d", count);
        push(SEG_GAP, count);
      end else begin
        value[0] = word.atoi();
        fields   = $fscanf(fd, "%d %d %d %d", value[1], value[2], value[3], count);
        if (fields != 4) begin
          $display("QD ERROR: malformed line in %s", path);
          errors++;
          break;
        end
        push(SEG_CONST, count, value[0][15:0], value[1][15:0], value[2][15:0], value[3][15:0]);
      end
    end
    $fclose(fd);
  endfunction

  function automatic void set_interval(input longint cycles);
    interval = (cycles < 1) ? 1 : cycles;
  endfunction

  function automatic void set_spu(input int samples);
    spu       = (samples < 1) ? 1 : samples;
    in_update = 0;
    for (int q = 0; q < 4; q++) sums[q] = 0;
  endfunction

  function automatic void start_at(input longint cycle);
    next_cycle = cycle;
  endfunction

  function automatic void stop();
    segments.delete();
  endfunction

  function automatic bit drained();
    return segments.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Player
  // ---------------------------------------------------------------------------
  // i_cycle is the number of the coming edge once the edge that raised it
  // has passed, so a sample set up here is taken in cycle i_cycle.
  always @(posedge i_clk) begin
    logic [SAMPLE_W-1:0] value[4];
    bit present;
    #0.5;
    o_qd_valid = 1'b0;
    present    = 1'b0;
    if (segments.size() > 0 && i_cycle >= next_cycle) begin
      case (segments[0].kind)
        SEG_CONST: begin
          value   = segments[0].value;
          present = 1'b1;
        end
        SEG_PLANT: begin
          u_plant.sample(in_update == 0, value[0], value[1], value[2], value[3]);
          present = 1'b1;
        end
        default: ;
      endcase
      if (--segments[0].count == 0) void'(segments.pop_front());
      next_cycle = i_cycle + interval;
    end
    if (present) begin
      o_qd_valid = 1'b1;
      o_qd_a     = value[0];
      o_qd_b     = value[1];
      o_qd_c     = value[2];
      o_qd_d     = value[3];
      samples_sent++;
      for (int q = 0; q < 4; q++) sums[q] += longint'(value[q]);
      if (++in_update == spu) begin
        if (keep_updates) begin
          update_t update;
          update.last_cycle = i_cycle;
          update.sums       = sums;
          updates.push_back(update);
        end
        in_update = 0;
        for (int q = 0; q < 4; q++) sums[q] = 0;
      end
    end
  end

endmodule
