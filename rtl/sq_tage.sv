// TAGE direction predictor over the bimodal base. Every tagged table is read in S0 with the
// block's folds, and in S1 the longest matching table provides each slot's direction, with the
// next match (or the base) as the alternate for new entries. A committed block becomes at most
// one row change per table, queued in that table, and after every 2^TageAgeBits committed blocks
// that train TAGE we start an aging walk that clears every useful bit.
module sq_tage
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Prediction read (S0), made when requested and not killed, and response (S1)
    input  logic                req_valid_i,
    input  logic                req_kill_i,
    input  sq_vaddr_t           req_pc_i,
    input  sq_hist_cp_t         req_hist_i,
    output logic                resp_valid_o,
    input  logic          [1:0] base_taken_i,
    output logic          [1:0] resp_taken_o,
    output sq_tage_meta_t       resp_meta_o,

    // Commit update
    input  sq_pred_update_t update_i,
    output logic            drop_o,
    output logic            busy_o,
    output logic            aged_o
);

  localparam int unsigned Tables = Cfg.TageTables;
  localparam int unsigned IndexBits = $clog2(Cfg.TageRows);
  localparam int unsigned ProviderBits = $bits(resp_meta_o[0].provider);
  localparam int unsigned UseAltBits = 4;
  localparam logic signed [UseAltBits-1:0] UseAltMax = {1'b0, {(UseAltBits - 1) {1'b1}}};
  localparam logic signed [UseAltBits-1:0] UseAltMin = {1'b1, {(UseAltBits - 1) {1'b0}}};
  localparam logic signed [TageCtrBits-1:0] CtrMax = {1'b0, {(TageCtrBits - 1) {1'b1}}};
  localparam logic signed [TageCtrBits-1:0] CtrMin = {1'b1, {(TageCtrBits - 1) {1'b0}}};

  // Tables
  logic [Tables-1:0] table_valid;
  logic [Tables-1:0][1:0] table_hit;
  logic [Tables-1:0][1:0][TageCtrBits-1:0] table_ctr;
  logic [Tables-1:0][1:0] table_useful;
  logic [Tables-1:0] change_valid;
  logic [Tables-1:0][1:0] change_train;
  logic [Tables-1:0][1:0] change_alloc;
  logic [Tables-1:0][1:0] change_set_useful;
  logic [Tables-1:0][1:0] change_clear_useful;
  logic [Tables-1:0] table_drop;
  logic [Tables-1:0] table_sweep;
  logic [Tables-1:0] table_aged;
  logic age_start;
  logic req_read;

  assign req_read = req_valid_i && enable_i;

  for (genvar tbl = 0; tbl < Tables; tbl++) begin : g_table
    sq_tage_table #(
        .Cfg  (Cfg),
        .Table(tbl)
    ) u_table (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .req_valid_i       (req_read),
        .req_kill_i        (req_kill_i),
        .req_pc_i          (req_pc_i),
        .req_fold_idx_i    (req_hist_i.idx[tbl][IndexBits-1:0]),
        .req_fold_tag0_i   (req_hist_i.tag0[tbl]),
        .req_fold_tag1_i   (req_hist_i.tag1[tbl]),
        .resp_valid_o      (table_valid[tbl]),
        .resp_hit_o        (table_hit[tbl]),
        .resp_ctr_o        (table_ctr[tbl]),
        .resp_useful_o     (table_useful[tbl]),
        .upd_valid_i       (change_valid[tbl]),
        .upd_pc_i          (update_i.pc),
        .upd_fold_idx_i    (update_i.meta.hist.idx[tbl][IndexBits-1:0]),
        .upd_fold_tag0_i   (update_i.meta.hist.tag0[tbl]),
        .upd_fold_tag1_i   (update_i.meta.hist.tag1[tbl]),
        .upd_train_i       (change_train[tbl]),
        .upd_alloc_i       (change_alloc[tbl]),
        .upd_set_useful_i  (change_set_useful[tbl]),
        .upd_clear_useful_i(change_clear_useful[tbl]),
        .upd_taken_i       (update_i.br_taken),
        .upd_drop_o        (table_drop[tbl]),
        .age_start_i       (age_start),
        .sweep_o           (table_sweep[tbl]),
        .aged_o            (table_aged[tbl])
    );
  end

  assign busy_o = |table_sweep;
  assign drop_o = |table_drop;
  assign aged_o = |table_aged;

  // S1 valid
  logic resp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= req_read && !req_kill_i && !busy_o;
    end
  end

  assign resp_valid_o = resp_valid_q;

  // Use-alternate counter
  logic signed [UseAltBits-1:0] use_alt_q;
  logic signed [UseAltBits-1:0] use_alt_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_alt_q <= '0;
    end else begin
      use_alt_q <= use_alt_d;
    end
  end

  // Provider and alternate per slot, selected in parallel from the hits above each table rather
  // than by a priority chain, because the BPU builds its final prediction from resp_taken_o in the
  // same cycle. A table that did not answer has no hit, so with no answer every slot takes the
  // base.
  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      logic [Tables-1:0] hit;
      logic [Tables-1:0] table_taken;
      logic [Tables-1:0] table_new;
      logic [Tables-1:0] hit_above;
      logic [Tables-1:0] two_above;
      logic [Tables-1:0] provider_sel;
      logic [Tables-1:0] alt_sel;
      logic provider_found;
      logic provider_taken;
      logic provider_new;
      logic alt_taken;

      for (int unsigned tbl = 0; tbl < Tables; tbl++) begin
        logic signed [TageCtrBits-1:0] ctr;
        ctr = table_ctr[tbl][slot];
        hit[tbl] = table_hit[tbl][slot];
        table_taken[tbl] = !ctr[TageCtrBits-1];
        table_new[tbl] = (ctr == '0 || ctr == '1) && !table_useful[tbl][slot];
      end

      for (int unsigned tbl = 0; tbl < Tables; tbl++) begin
        hit_above[tbl] = (hit >> (tbl + 1)) != '0;
      end
      for (int unsigned tbl = 0; tbl < Tables; tbl++) begin
        two_above[tbl] = ((hit & hit_above) >> (tbl + 1)) != '0;
      end
      provider_sel = hit & ~hit_above;
      alt_sel = hit & hit_above & ~two_above;

      provider_found = hit != '0;
      provider_taken = (provider_sel & table_taken) != '0;
      provider_new = (provider_sel & table_new) != '0;
      alt_taken = (alt_sel != '0) ? (alt_sel & table_taken) != '0 : base_taken_i[slot];

      resp_meta_o[slot] = '0;
      for (int unsigned tbl = 0; tbl < Tables; tbl++) begin
        if (provider_sel[tbl]) begin
          resp_meta_o[slot].provider = ProviderBits'(tbl + 1);
          resp_meta_o[slot].ctr = table_ctr[tbl][slot];
          resp_meta_o[slot].useful = table_useful[tbl][slot];
        end
        // A table that made no read is never free, so a block predicted with TAGE off or
        // sweeping allocates nothing
        resp_meta_o[slot].free[tbl] = table_valid[tbl] && !table_useful[tbl][slot];
      end
      resp_meta_o[slot].provider_taken = provider_found ? provider_taken : base_taken_i[slot];
      resp_meta_o[slot].alt_taken = alt_taken;
      resp_meta_o[slot].used_alt = provider_found && provider_new && !use_alt_q[UseAltBits-1];
      resp_meta_o[slot].taken = resp_meta_o[slot].used_alt ? alt_taken :
          resp_meta_o[slot].provider_taken;

      resp_taken_o[slot] = resp_meta_o[slot].taken;
    end
  end

  // Commit update: each slot that trained TAGE at this offset becomes actions on table rows. A
  // mispredicted slot allocates in every table above its provider whose entry was free.
  logic [1:0] slot_trains;
  logic [1:0] alt_vote;
  logic [1:0] alt_right;
  logic [1:0] meta_used_alt;
  logic [1:0][Tables-1:0] alloc_allowed;

  always_comb begin
    change_train = '0;
    change_alloc = '0;
    change_set_useful = '0;
    change_clear_useful = '0;

    for (int unsigned slot = 0; slot < 2; slot++) begin
      sq_tage_slot_meta_t meta;
      logic outcome;
      logic has_provider;
      logic [ProviderBits-1:0] provider_table;
      logic new_entry;
      logic directions_differ;
      logic ctr_saturated;
      logic useful_target;
      logic provider_change;
      logic allocate;
      logic [Tables-1:0] above;
      logic [Tables-1:0] candidates;

      meta = update_i.meta.tage[slot];
      meta_used_alt[slot] = meta.used_alt;
      outcome = update_i.br_taken[slot];
      slot_trains[slot] = update_i.valid && update_i.pd.cfi[slot].valid &&
          update_i.pd.cfi[slot].kind == SqCfiBranch &&
          update_i.pd.cfi[slot].offset <= update_i.end_offset &&
          update_i.pred_slots[slot].valid &&
          update_i.pred_slots[slot].offset == update_i.pd.cfi[slot].offset;

      has_provider = meta.provider != '0 && meta.provider <= ProviderBits'(Tables);
      provider_table = meta.provider - 1'b1;
      new_entry = has_provider && (meta.ctr == '0 || meta.ctr == '1) && !meta.useful;
      directions_differ = meta.provider_taken != meta.alt_taken;

      alt_vote[slot] = slot_trains[slot] && new_entry && directions_differ;
      alt_right[slot] = meta.alt_taken == outcome;

      // Changes judged from the prediction-time values; a saturated counter with a settled
      // useful bit sends nothing
      ctr_saturated = outcome ? meta.ctr == CtrMax : meta.ctr == CtrMin;
      useful_target = meta.provider_taken == outcome;
      provider_change = !ctr_saturated || (directions_differ && meta.useful != useful_target);

      allocate = slot_trains[slot] && meta.taken != outcome &&
          !(has_provider && provider_table == ProviderBits'(Tables - 1));
      for (int unsigned tbl = 0; tbl < Tables; tbl++) begin
        above[tbl] = !has_provider || ProviderBits'(tbl) > provider_table;
      end
      candidates = above & meta.free[Tables-1:0];
      alloc_allowed[slot] = candidates;

      for (int unsigned tbl = 0; tbl < Tables; tbl++) begin
        if (slot_trains[slot] && has_provider && provider_change &&
            provider_table == ProviderBits'(tbl)) begin
          change_train[tbl][slot] = 1'b1;
          change_set_useful[tbl][slot] = directions_differ && useful_target;
          change_clear_useful[tbl][slot] = directions_differ && !useful_target;
        end
        if (allocate && candidates[tbl]) begin
          change_alloc[tbl][slot] = 1'b1;
        end
        if (allocate && candidates == '0 && above[tbl]) begin
          change_clear_useful[tbl][slot] = 1'b1;
        end
      end
    end

    for (int unsigned tbl = 0; tbl < Tables; tbl++) begin
      change_valid[tbl] = (change_train[tbl] | change_alloc[tbl] | change_clear_useful[tbl]) != '0;
    end
  end

  // Use-alternate training, slot 0 before slot 1
  always_comb begin
    use_alt_d = use_alt_q;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (alt_vote[slot]) begin
        if (alt_right[slot] && use_alt_d != UseAltMax) use_alt_d = use_alt_d + 1'b1;
        else if (!alt_right[slot] && use_alt_d != UseAltMin) use_alt_d = use_alt_d - 1'b1;
      end
    end
  end

  // Aging period over the committed blocks that train TAGE
  logic [TageAgeBits-1:0] age_count_q;
  logic block_trains;

  assign block_trains = slot_trains != '0;
  assign age_start = block_trains && age_count_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_count_q <= '0;
    end else if (block_trains) begin
      age_count_q <= age_count_q + 1'b1;
    end
  end

  // Inputs that TAGE does not use: fields of other predictors, and the folds, index bits and free
  // bits past this build's tables
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{
        req_hist_i.ptr,
        update_i.meta.hist.ptr,
        update_i.taken,
        update_i.target,
        update_i.mispredict,
        update_i.pd.third,
        update_i.pd.cfi[0].target_lo,
        update_i.pd.cfi[0].carry,
        update_i.pd.cfi[1].target_lo,
        update_i.pd.cfi[1].carry,
        update_i.pred_slots[0].kind,
        update_i.pred_slots[1].kind,
        update_i.meta.btb,
        update_i.meta.bim,
        update_i.meta.ubtb,
        update_i.meta.ind,
        update_i.meta.ras,
        meta_used_alt
    };
    for (int unsigned tbl = 0; tbl < MaxTageTables; tbl++) begin
      for (int unsigned pos = 0; pos < MaxTageIdxBits; pos++) begin
        if (tbl >= Tables || pos >= IndexBits) begin
          unused_inputs = unused_inputs ^ req_hist_i.idx[tbl][pos] ^
              update_i.meta.hist.idx[tbl][pos];
        end
      end
      if (tbl >= Tables) begin
        unused_inputs = unused_inputs ^ (^{req_hist_i.tag0[tbl], req_hist_i.tag1[tbl],
            update_i.meta.hist.tag0[tbl], update_i.meta.hist.tag1[tbl],
            update_i.meta.tage[0].free[tbl], update_i.meta.tage[1].free[tbl]});
      end
    end
  end

  // Assertions
  a_tables_answer_in_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_valid != '0 |-> resp_valid_o)
  else $error("TAGE table answered outside a response");

  a_sweeps_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_sweep == '0 || table_sweep == '1)
  else $error("TAGE tables out of step in the reset sweep");

  a_no_hit_while_sweeping :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |=> table_hit == '0)
  else $error("TAGE hit from a read during the reset sweep");

  logic [1:0][Tables-1:0] alloc_by_slot;

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      for (int unsigned tbl = 0; tbl < Tables; tbl++) begin
        alloc_by_slot[slot][tbl] = change_alloc[tbl][slot];
      end
    end
  end

  a_allocation_above_provider :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (alloc_by_slot[0] & ~alloc_allowed[0]) == '0 && (alloc_by_slot[1] & ~alloc_allowed[1]) == '0)
  else $error("TAGE allocated a slot in a table that was not free above its provider");

  a_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_o |-> !$isunknown(
      {resp_taken_o, resp_meta_o}
  ))
  else $error("unknown TAGE response");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid_i, req_kill_i, enable_i, update_i.valid, resp_valid_o, drop_o, busy_o, use_alt_q}
  ))
  else $error("unknown control on TAGE ports");

  a_update_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i.valid |-> !$isunknown(
      {
        update_i.pc,
        update_i.pd,
        update_i.end_offset,
        update_i.br_taken,
        update_i.pred_slots,
        update_i.meta.tage,
        update_i.meta.hist
      }
  ))
  else $error("unknown field in a TAGE update");

endmodule
