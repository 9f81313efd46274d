// =============================================================================
// cpd_outer.sv : outer convolutional BCJR decoder
// =============================================================================

module cpd_outer
  import cpd_pkg::*;
#(
    localparam int DEC_WORD_W      = 2 * WIN_LEN,
    localparam int DEC_SEG_WORDS   = (DEC_BITS_MAX / ENGINES + DEC_WORD_W - 1) / DEC_WORD_W,
    localparam int DEC_WORD_ADDR_W = $clog2(DEC_SEG_WORDS)
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic                                                       i_srst,
    input  logic                                                       i_start,
    input  rate_e                                                      i_rate,
    input  logic                                                       i_first_iter,
    input  logic                                                       i_dbuf,
    output logic                                                       o_busy,
    output logic                                                       o_done,
    output logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0]                o_llr_rd_en,
    output logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0][LLR_ROW_W-1:0] o_llr_rd_row,
    input  logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0][    LLR_W-1:0] i_llr_rd_data,
    output logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0]                o_llr_wr_en,
    output logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0][LLR_ROW_W-1:0] o_llr_wr_row,
    output logic  [      LLR_BANKS-1:0][ LLR_LANES-1:0][    LLR_W-1:0] o_llr_wr_data,
    output logic                                                       o_dec_wr_en,
    output logic                                                       o_dec_wr_buf,
    output logic  [DEC_WORD_ADDR_W-1:0]                                o_dec_wr_word,
    output logic  [        ENGINES-1:0][DEC_WORD_W-1:0]                o_dec_wr_data
);

  localparam int POS = 3;
  localparam int BANK_W = $clog2(LLR_BANKS);
  localparam int LANE_W = $clog2(LLR_LANES);
  localparam int STEP_W = 10;
  localparam int SLOT_W = 5;
  localparam int CYC_W = 10;
  localparam int WIN_ADDR_W = $clog2(2 * WIN_LEN);
  localparam int BF_ADDR_W = 5;
  localparam int DEC_IDX_W = $clog2(DEC_WORD_W);
  localparam int PI_STATE_W = POS * (3 * (BANK_W + LLR_ROW_W + LANE_W) + LLR_BANKS * BANK_W);

  // Stage of each step relative to its address cycle
  localparam int ST_ROUTE = 1 + LLR_RD_LAT;
  localparam int ST_FWD = ST_ROUTE + 2;
  localparam int ST_BRD = ST_FWD;
  localparam int ST_BWD = ST_BRD + 2;
  localparam int ST_EXT = ST_BWD + 4;
  localparam int ST_LAST = ST_EXT + 1;

  localparam logic [SM_W-1:0] SM_KNOWN = SM_W'(SM_KNOWN_NEG);

  typedef logic [ENGINES-1:0][POS-1:0][BANK_W-1:0] bank_map_t;

  // ---------------------------------------------------------------------------
  // Phase control
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              fwd_valid;
    logic [STEP_W-1:0] fwd_step;
    logic              bwd_valid;
    logic [STEP_W-1:0] bwd_step;
    logic              sub_last;
    logic [SLOT_W-1:0] slot;
  } ctl_t;

  logic               run_r;
  logic  [ CYC_W-1:0] cyc_r;
  rate_e              rate_r;
  logic               first_r;
  logic               dbuf_r;
  logic  [STEP_W-1:0] steps;
  logic  [SLOT_W-1:0] windows;
  logic  [ CYC_W-1:0] cyc_end;
  logic               phase_end;
  logic               rate23;
  logic               rate13;

  always_comb begin
    unique case (rate_r)
      RATE_1_2: begin
        steps   = STEP_W'(525);
        windows = SLOT_W'(17);
      end
      RATE_2_3: begin
        steps   = STEP_W'(700);
        windows = SLOT_W'(22);
      end
      default: begin
        steps   = STEP_W'(350);
        windows = SLOT_W'(11);
      end
    endcase
  end

  assign rate23    = (rate_r == RATE_2_3);
  assign rate13    = (rate_r == RATE_1_3);
  assign cyc_end   = CYC_W'({windows + SLOT_W'(1), 5'd0}) + CYC_W'(ST_LAST - 1);
  assign phase_end = run_r && (cyc_r == cyc_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      run_r   <= 1'b0;
      cyc_r   <= '0;
      rate_r  <= RATE_1_3;
      first_r <= 1'b0;
      dbuf_r  <= 1'b0;
    end else if (i_start && !run_r) begin
      run_r   <= 1'b1;
      cyc_r   <= '0;
      rate_r  <= i_rate;
      first_r <= i_first_iter;
      dbuf_r  <= i_dbuf;
    end else if (run_r) begin
      cyc_r <= cyc_r + CYC_W'(1);
      if (phase_end) begin
        run_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_done <= 1'b0;
    end else begin
      o_done <= phase_end;
    end
  end

  assign o_busy = run_r;

  // Window slot n and sub-slot j of the address cycle
  ctl_t              ctl;
  logic [SLOT_W-1:0] slot;
  logic [       4:0] sub;
  logic [STEP_W-1:0] bwd_step;

  assign slot     = SLOT_W'(cyc_r >> 5);
  assign sub      = cyc_r[4:0];
  assign bwd_step = {slot - SLOT_W'(1), ~sub};

  always_comb begin
    ctl.fwd_valid = run_r && (slot < windows) && (STEP_W'(cyc_r) < steps);
    ctl.fwd_step  = STEP_W'(cyc_r);
    ctl.bwd_valid = run_r && (slot != '0) && (slot <= windows) && (bwd_step < steps);
    ctl.bwd_step  = bwd_step;
    ctl.sub_last  = run_r && (sub == 5'd31);
    ctl.slot      = slot;
  end

  ctl_t ctl_d[ST_LAST+1];

  assign ctl_d[0] = ctl;

  for (genvar k = 1; k <= ST_LAST; k++) begin : g_ctl_pipe
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_srst) begin
        ctl_d[k] <= '0;
      end else begin
        ctl_d[k] <= ctl_d[k-1];
      end
    end
  end

  // Kept positions of a step; rate 2/3 keeps p1 of odd steps at position 2
  function automatic logic [POS-1:0] keep_of(input logic valid, input logic odd, input logic r13,
                                             input logic r23);
    logic [POS-1:0] keep;
    if (!valid) begin
      keep = '0;
    end else if (r13) begin
      keep = 3'b111;
    end else if (r23 && odd) begin
      keep = 3'b100;
    end else begin
      keep = 3'b011;
    end
    return keep;
  endfunction

  // ---------------------------------------------------------------------------
  // Forward address generator
  // ---------------------------------------------------------------------------
  logic      [PI_STATE_W-1:0]                fwd_pi_state;
  logic      [       POS-1:0][   LANE_W-1:0] fwd_lane;
  logic      [       POS-1:0][LLR_ROW_W-1:0] fwd_row;
  bank_map_t                                 fwd_bank;
  logic                                      fwd_advance;

  assign fwd_advance = run_r && (!rate23 || cyc_r[0]);

  cpd_outer_pi u_fwd_pi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init      (i_start && !run_r),
      .i_stride3   (i_start && !run_r ? (i_rate != RATE_1_2) : (rate_r != RATE_1_2)),
      .i_load      (1'b0),
      .i_load_state('0),
      .i_advance   (fwd_advance),
      .i_retreat   (1'b0),
      .o_state     (fwd_pi_state),
      .o_lane      (fwd_lane),
      .o_row       (fwd_row),
      .o_bank      (fwd_bank)
  );

  // ---------------------------------------------------------------------------
  // LLR reads
  // ---------------------------------------------------------------------------
  logic [POS-1:0] fwd_keep;

  assign fwd_keep = keep_of(ctl.fwd_valid, cyc_r[0], rate13, rate23);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_llr_rd_en <= '0;
    end else begin
      for (int b = 0; b < LLR_BANKS; b++) begin
        for (int l = 0; l < LLR_LANES; l++) begin
          o_llr_rd_en[b][l] <= 1'b0;
          for (int g = 0; g < POS; g++) begin
            if (fwd_keep[g] && (int'(fwd_lane[g]) == l)) begin
              o_llr_rd_en[b][l] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < LLR_BANKS; b++) begin
      for (int l = 0; l < LLR_LANES; l++) begin
        o_llr_rd_row[b][l] <= '0;
        for (int g = 0; g < POS; g++) begin
          if (fwd_keep[g] && (int'(fwd_lane[g]) == l)) begin
            o_llr_rd_row[b][l] <= fwd_row[g];
          end
        end
      end
    end
  end

  // Routing of read data back to the engines
  bank_map_t                       route_bank_d[ST_ROUTE+1];
  logic      [POS-1:0][LANE_W-1:0] route_lane_d[ST_ROUTE+1];
  logic      [POS-1:0]             route_keep_d[ST_ROUTE+1];
  logic                            route_odd_d [ST_ROUTE+1];

  assign route_bank_d[0] = fwd_bank;
  assign route_lane_d[0] = fwd_lane;
  assign route_keep_d[0] = fwd_keep;
  assign route_odd_d[0]  = rate23 && cyc_r[0];

  for (genvar k = 1; k <= ST_ROUTE; k++) begin : g_route_pipe
    always_ff @(posedge i_clk) begin
      route_bank_d[k] <= route_bank_d[k-1];
      route_lane_d[k] <= route_lane_d[k-1];
      route_odd_d[k]  <= route_odd_d[k-1];
      if (!i_rst_n || i_srst) begin
        route_keep_d[k] <= '0;
      end else begin
        route_keep_d[k] <= route_keep_d[k-1];
      end
    end
  end

  logic [ENGINES-1:0][2:0][LLR_W-1:0] eng_llr;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      logic [POS-1:0][LLR_W-1:0] data;
      for (int g = 0; g < POS; g++) begin
        data[g] = route_keep_d[ST_ROUTE][g]
                ? i_llr_rd_data[route_bank_d[ST_ROUTE][e][g]][route_lane_d[ST_ROUTE][g]] : '0;
      end
      eng_llr[e][0] = data[0];
      eng_llr[e][1] = route_odd_d[ST_ROUTE] ? data[2] : data[1];
      eng_llr[e][2] = route_odd_d[ST_ROUTE] ? '0 : data[2];
    end
  end

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  logic [ENGINES-1:0][           2:0][ SM_W-1:0] alpha_end;
  logic [ENGINES-1:0][           2:0][ SM_W-1:0] beta0;
  logic [ENGINES-1:0][           2:0][ SM_W-1:0] alpha_init;
  logic [ENGINES-1:0][           2:0][ SM_W-1:0] beta_nbr;
  logic [ENGINES-1:0][           2:0][LLR_W-1:0] ext;
  logic [ENGINES-1:0][DEC_WORD_W-1:0]            dec_word;
  logic [ENGINES-1:0]                            dec_en;

  // Known start of engine 0 and known end of engine 15
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      if (e == 0) begin
        alpha_init[e] = {3{SM_KNOWN}};
      end else begin
        alpha_init[e] = i_first_iter ? '0 : alpha_end[e-1];
      end
      if (e == ENGINES - 1) begin
        beta_nbr[e] = {3{SM_KNOWN}};
      end else begin
        beta_nbr[e] = first_r ? '0 : beta0[e+1];
      end
    end
  end

  // Each stage uses only some fields of the control word
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t              c_fwd;
  ctl_t              c_brd;
  ctl_t              c_bwd;
  ctl_t              c_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              binit_rd_en;
  logic              bwd_last;
  logic              bwd_store;
  logic              binit_nbr;
  logic              dec_flush;
  logic [SLOT_W-1:0] ext_win;

  assign c_fwd = ctl_d[ST_FWD];
  assign c_brd = ctl_d[ST_BRD];
  assign c_bwd = ctl_d[ST_BWD];
  assign c_ext = ctl_d[ST_EXT];

  assign binit_rd_en = c_brd.sub_last && (c_brd.slot + SLOT_W'(1) < windows);
  assign bwd_last = c_bwd.sub_last && (c_bwd.slot < windows);
  assign bwd_store = c_bwd.sub_last && (c_bwd.slot != '0) && (c_bwd.slot <= windows);
  assign binit_nbr = (c_bwd.slot + SLOT_W'(1) == windows);
  assign ext_win = c_ext.slot - SLOT_W'(1);
  assign dec_flush   = c_ext.sub_last && (c_ext.slot != '0) && (c_ext.slot <= windows)
                     && (ext_win[0] || (c_ext.slot == windows));

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      dec_en[e] = c_ext.bwd_valid;
      if ((e == ENGINES - 1) && (c_ext.bwd_step >= steps - STEP_W'(2))) begin
        dec_en[e] = 1'b0;
      end
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    cpd_outer_engine u_engine (
        .i_clk          (i_clk),
        .i_first_iter   (first_r),
        .i_phase_end    (phase_end),
        .i_fwd_load     (i_start && !run_r),
        .i_alpha_init   (alpha_init[e]),
        .i_llr          (eng_llr[e]),
        .i_fwd_valid    (c_fwd.fwd_valid),
        .i_fwd_addr     (c_fwd.fwd_step[WIN_ADDR_W-1:0]),
        .i_bwd_rd_en    (c_brd.bwd_valid),
        .i_bwd_rd_addr  (c_brd.bwd_step[WIN_ADDR_W-1:0]),
        .i_binit_rd_en  (binit_rd_en),
        .i_binit_rd_idx (BF_ADDR_W'(c_brd.slot + SLOT_W'(1))),
        .i_bwd_valid    (c_bwd.bwd_valid),
        .i_bwd_last     (bwd_last),
        .i_bwd_store    (bwd_store),
        .i_bwd_store_idx(BF_ADDR_W'(c_bwd.slot - SLOT_W'(1))),
        .i_binit_nbr    (binit_nbr),
        .i_beta_nbr     (beta_nbr[e]),
        .i_dec_en       (dec_en[e]),
        .i_dec_idx      (c_ext.bwd_step[DEC_IDX_W-1:0]),
        .i_dec_flush    (dec_flush),
        .o_alpha_end    (alpha_end[e]),
        .o_beta0        (beta0[e]),
        .o_ext          (ext[e]),
        .o_dec_word     (dec_word[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Decision words
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_dec_wr_en <= 1'b0;
    end else begin
      o_dec_wr_en <= dec_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    o_dec_wr_buf  <= dbuf_r;
    o_dec_wr_word <= DEC_WORD_ADDR_W'(ext_win >> 1);
  end

  assign o_dec_wr_data = dec_word;

  // ---------------------------------------------------------------------------
  // Backward address generator
  // ---------------------------------------------------------------------------
  // The forward state at the last step of a window is held until the write
  // stage of the first backward step reaches it, then stepped back.
  logic      [PI_STATE_W-1:0]                snap_r;
  logic      [PI_STATE_W-1:0]                bwd_pi_state;
  logic      [       POS-1:0][   LANE_W-1:0] bwd_lane;
  logic      [       POS-1:0][LLR_ROW_W-1:0] bwd_row;
  bank_map_t                                 bwd_bank;
  logic                                      bwd_load;
  logic                                      bwd_retreat;

  always_ff @(posedge i_clk) begin
    if (sub == 5'd31) begin
      snap_r <= fwd_pi_state;
    end
  end

  assign bwd_load    = run_r && (cyc_r >= CYC_W'(WIN_LEN)) && (sub == 5'(ST_EXT - 1));
  assign bwd_retreat = run_r && !bwd_load && (!rate23 || !c_ext.bwd_step[0]);

  cpd_outer_pi u_bwd_pi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init      (1'b0),
      .i_stride3   (rate_r != RATE_1_2),
      .i_load      (bwd_load),
      .i_load_state(snap_r),
      .i_advance   (1'b0),
      .i_retreat   (bwd_retreat),
      .o_state     (bwd_pi_state),
      .o_lane      (bwd_lane),
      .o_row       (bwd_row),
      .o_bank      (bwd_bank)
  );

  // ---------------------------------------------------------------------------
  // LLR writes
  // ---------------------------------------------------------------------------
  logic [    POS-1:0]                     wr_keep;
  logic [ENGINES-1:0][POS-1:0][LLR_W-1:0] pos_data;

  assign wr_keep = keep_of(c_ext.bwd_valid, c_ext.bwd_step[0], rate13, rate23);

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      pos_data[e][0] = ext[e][0];
      pos_data[e][1] = ext[e][1];
      pos_data[e][2] = rate23 ? ext[e][1] : ext[e][2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_llr_wr_en <= '0;
    end else begin
      for (int b = 0; b < LLR_BANKS; b++) begin
        for (int l = 0; l < LLR_LANES; l++) begin
          o_llr_wr_en[b][l] <= 1'b0;
          for (int g = 0; g < POS; g++) begin
            if (wr_keep[g] && (int'(bwd_lane[g]) == l)) begin
              o_llr_wr_en[b][l] <= 1'b1;
            end
          end
        end
      end
    end
  end

  for (genvar b = 0; b < LLR_BANKS; b++) begin : g_wr_bank
    for (genvar l = 0; l < LLR_LANES; l++) begin : g_wr_lane
      always_ff @(posedge i_clk) begin
        logic [LLR_ROW_W-1:0] row;
        logic [    LLR_W-1:0] data;
        row  = '0;
        data = '0;
        for (int g = 0; g < POS; g++) begin
          if (wr_keep[g] && (int'(bwd_lane[g]) == l)) begin
            row = bwd_row[g];
            for (int e = 0; e < ENGINES; e++) begin
              if (int'(bwd_bank[e][g]) == b) begin
                data = data | pos_data[e][g];
              end
            end
          end
        end
        o_llr_wr_row[b][l]  <= row;
        o_llr_wr_data[b][l] <= data;
      end
    end
  end

`ifndef SYNTHESIS
  logic [PI_STATE_W-1:0] unused_state;
  assign unused_state = bwd_pi_state;

  // Kept positions of a step use distinct lanes
  for (genvar g = 0; g < POS; g++) begin : g_lane_check
    for (genvar h = g + 1; h < POS; h++) begin : g_other
      a_rd_lanes_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (fwd_keep[g] && fwd_keep[h]) |-> (fwd_lane[g] != fwd_lane[h]));
      a_wr_lanes_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (wr_keep[g] && wr_keep[h]) |-> (bwd_lane[g] != bwd_lane[h]));
    end
  end

  // Every bank is addressed by exactly one engine for each kept position
  for (genvar g = 0; g < POS; g++) begin : g_bank_check
    for (genvar b = 0; b < LLR_BANKS; b++) begin : g_bank
      logic [ENGINES-1:0] hit_fwd;
      logic [ENGINES-1:0] hit_bwd;
      for (genvar e = 0; e < ENGINES; e++) begin : g_eng
        assign hit_fwd[e] = (int'(fwd_bank[e][g]) == b);
        assign hit_bwd[e] = (int'(bwd_bank[e][g]) == b);
      end
      a_rd_bank_perm :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_keep[g] |-> $onehot(hit_fwd));
      a_wr_bank_perm :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_keep[g] |-> $onehot(hit_bwd));
    end
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) i_start |-> !run_r);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) o_done |=> !o_done);
`endif

endmodule
