// =============================================================================
// cpd_outer.sv : outer convolutional BCJR decoder
// =============================================================================

module cpd_outer
  import cpd_pkg::*;
  import cpd_outer_pkg::*;
(
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic                                                       i_srst_nxt,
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

  localparam int BANK_W = $clog2(LLR_BANKS);
  localparam int LANE_W = $clog2(LLR_LANES);
  localparam int PI_STATE_W = POS * (3 * (BANK_W + LLR_ROW_W + LANE_W) + LLR_BANKS * BANK_W);

  localparam logic [SM_W-1:0] SM_KNOWN = SM_W'(SM_KNOWN_NEG);

  typedef logic [ENGINES-1:0][POS-1:0][BANK_W-1:0] bank_map_t;

  // ---------------------------------------------------------------------------
  // Soft reset copy
  // ---------------------------------------------------------------------------
  logic srst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srst_r <= 1'b0;
    end else begin
      srst_r <= i_srst_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase control and stage pipeline
  // ---------------------------------------------------------------------------
  logic                   busy;
  logic                   load;
  logic                   phase_end;
  rate_e                  rate;
  logic                   first;
  logic                   dbuf_r;
  logic  [    STEP_W-1:0] steps;
  logic                   odd_cycle;
  logic                   snap;
  logic                   bwd_load;
  logic                   addr_valid;
  logic                   fwd_valid;
  logic  [WIN_ADDR_W-1:0] fwd_addr;
  logic                   bwd_rd_en;
  logic  [WIN_ADDR_W-1:0] bwd_rd_addr;
  logic                   binit_rd_en;
  logic  [ BF_ADDR_W-1:0] binit_rd_idx;
  logic                   bwd_valid;
  logic                   bwd_last;
  logic                   bwd_store;
  logic  [ BF_ADDR_W-1:0] bwd_store_idx;
  logic                   binit_nbr;
  logic                   ext_valid;
  logic  [    STEP_W-1:0] ext_step;
  logic  [    SLOT_W-1:0] ext_win;
  logic                   dec_flush;
  logic                   rate23;
  logic                   rate13;

  cpd_outer_schedule u_schedule (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_srst         (srst_r),
      .i_start        (i_start),
      .i_rate         (i_rate),
      .i_first_iter   (i_first_iter),
      .o_busy         (busy),
      .o_done         (o_done),
      .o_load         (load),
      .o_phase_end    (phase_end),
      .o_rate         (rate),
      .o_first_iter   (first),
      .o_steps        (steps),
      .o_odd          (odd_cycle),
      .o_snap         (snap),
      .o_bwd_load     (bwd_load),
      .o_addr_valid   (addr_valid),
      .o_fwd_valid    (fwd_valid),
      .o_fwd_addr     (fwd_addr),
      .o_bwd_rd_en    (bwd_rd_en),
      .o_bwd_rd_addr  (bwd_rd_addr),
      .o_binit_rd_en  (binit_rd_en),
      .o_binit_rd_idx (binit_rd_idx),
      .o_bwd_valid    (bwd_valid),
      .o_bwd_last     (bwd_last),
      .o_bwd_store    (bwd_store),
      .o_bwd_store_idx(bwd_store_idx),
      .o_binit_nbr    (binit_nbr),
      .o_ext_valid    (ext_valid),
      .o_ext_step     (ext_step),
      .o_ext_win      (ext_win),
      .o_dec_flush    (dec_flush)
  );

  assign o_busy = busy;
  assign rate23 = (rate == RATE_2_3);
  assign rate13 = (rate == RATE_1_3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
      dbuf_r <= 1'b0;
    end else if (load) begin
      dbuf_r <= i_dbuf;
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

  assign fwd_advance = busy && (!rate23 || odd_cycle);

  cpd_outer_pi u_fwd_pi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init      (load),
      .i_stride3   (load ? (i_rate != RATE_1_2) : (rate != RATE_1_2)),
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

  assign fwd_keep = keep_of(addr_valid, odd_cycle, rate13, rate23);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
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
  bank_map_t                       route_bank_d[ST_ENGINE+1];
  logic      [POS-1:0][LANE_W-1:0] route_lane_d[ ST_ROUTE+1];
  logic      [POS-1:0]             route_keep_d[ST_ENGINE+1];
  logic                            route_odd_d [ST_ENGINE+1];

  assign route_bank_d[0] = fwd_bank;
  assign route_lane_d[0] = fwd_lane;
  assign route_keep_d[0] = fwd_keep;
  assign route_odd_d[0]  = rate23 && odd_cycle;

  for (genvar k = 1; k <= ST_ENGINE; k++) begin : g_route_pipe
    always_ff @(posedge i_clk) begin
      route_bank_d[k] <= route_bank_d[k-1];
      route_odd_d[k]  <= route_odd_d[k-1];
      if (!i_rst_n || srst_r) begin
        route_keep_d[k] <= '0;
      end else begin
        route_keep_d[k] <= route_keep_d[k-1];
      end
    end
  end

  for (genvar k = 1; k <= ST_ROUTE; k++) begin : g_lane_pipe
    always_ff @(posedge i_clk) begin
      route_lane_d[k] <= route_lane_d[k-1];
    end
  end

  logic [ENGINES-1:0][2:0][LLR_W-1:0] eng_llr;
  logic [POS-1:0][LLR_BANKS-1:0][LLR_W-1:0] lane_data;
  logic [POS-1:0][LLR_BANKS-1:0][LLR_W-1:0] lane_data_r;

  // A position uses one lane in every bank, so its lane is picked once for
  // all engines and each engine then only selects a bank. The picked lanes
  // are registered before they cross to the engines, which are spread over
  // the whole decoder.
  always_comb begin
    for (int g = 0; g < POS; g++) begin
      for (int b = 0; b < LLR_BANKS; b++) begin
        lane_data[g][b] = i_llr_rd_data[b][route_lane_d[ST_ROUTE][g]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lane_data_r <= lane_data;
  end

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      logic [POS-1:0][LLR_W-1:0] data;
      for (int g = 0; g < POS; g++) begin
        data[g] = route_keep_d[ST_ENGINE][g] ? lane_data_r[g][route_bank_d[ST_ENGINE][e][g]] : '0;
      end
      eng_llr[e][0] = data[0];
      eng_llr[e][1] = route_odd_d[ST_ENGINE] ? data[2] : data[1];
      eng_llr[e][2] = route_odd_d[ST_ENGINE] ? '0 : data[2];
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

  // Known start of engine 0 and known end of engine 15. The forward start is
  // taken only in the load cycle, before the schedule has latched the first
  // iteration flag, so it reads the start input. The backward start is taken
  // in mid-phase and reads the latched flag.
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
        beta_nbr[e] = first ? '0 : beta0[e+1];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      dec_en[e] = ext_valid;
      if ((e == ENGINES - 1) && (ext_step >= steps - STEP_W'(2))) begin
        dec_en[e] = 1'b0;
      end
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    cpd_outer_engine u_engine (
        .i_clk          (i_clk),
        .i_first_iter   (first),
        .i_phase_end    (phase_end),
        .i_fwd_load     (load),
        .i_alpha_init   (alpha_init[e]),
        .i_llr          (eng_llr[e]),
        .i_fwd_valid    (fwd_valid),
        .i_fwd_addr     (fwd_addr),
        .i_bwd_rd_en    (bwd_rd_en),
        .i_bwd_rd_addr  (bwd_rd_addr),
        .i_binit_rd_en  (binit_rd_en),
        .i_binit_rd_idx (binit_rd_idx),
        .i_bwd_valid    (bwd_valid),
        .i_bwd_last     (bwd_last),
        .i_bwd_store    (bwd_store),
        .i_bwd_store_idx(bwd_store_idx),
        .i_binit_nbr    (binit_nbr),
        .i_beta_nbr     (beta_nbr[e]),
        .i_dec_en       (dec_en[e]),
        .i_dec_idx      (ext_step[DEC_IDX_W-1:0]),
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
    if (!i_rst_n || srst_r) begin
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
  logic                                      bwd_retreat;

  always_ff @(posedge i_clk) begin
    if (snap) begin
      snap_r <= fwd_pi_state;
    end
  end

  assign bwd_retreat = busy && !bwd_load && (!rate23 || !ext_step[0]);

  cpd_outer_pi u_bwd_pi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init      (1'b0),
      .i_stride3   (rate != RATE_1_2),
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
  logic [      POS-1:0]                     wr_keep;
  logic [  ENGINES-1:0][POS-1:0][LLR_W-1:0] pos_data;
  logic [LLR_BANKS-1:0][POS-1:0][LLR_W-1:0] bank_data;

  assign wr_keep = keep_of(ext_valid, ext_step[0], rate13, rate23);

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      pos_data[e][0] = ext[e][0];
      pos_data[e][1] = ext[e][1];
      pos_data[e][2] = rate23 ? ext[e][1] : ext[e][2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_r) begin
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

  // The data of a position for one bank is gathered once for all lanes of
  // that bank, and each lane then only selects a position
  always_comb begin
    for (int b = 0; b < LLR_BANKS; b++) begin
      for (int g = 0; g < POS; g++) begin
        bank_data[b][g] = '0;
        for (int e = 0; e < ENGINES; e++) begin
          if (int'(bwd_bank[e][g]) == b) begin
            bank_data[b][g] = bank_data[b][g] | pos_data[e][g];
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
            row  = bwd_row[g];
            data = data | bank_data[b][g];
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
`endif

endmodule
