// Statistical corrector beside TAGE. A bias table indexed by the block address and three tables
// indexed like TAGE tables 0 to 2 are read in S0, and in S1 we add their votes for each slot and
// each possible TAGE direction and compare the sums with the threshold of both confidence
// classes, so the BPU only has to pick a result once TAGE's direction is known. At commit a slot
// trains its four counters when the corrector was wrong or unsure, and the threshold adapts.
module sq_sc
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Prediction read (S0) and response (S1)
    input  logic                                  req_valid_i,
    input  logic                                  req_kill_i,
    input  sq_vaddr_t                             req_pc_i,
    input  sq_hist_cp_t                           req_hist_i,
    output logic                                  resp_valid_o,
    output logic        [1:0][1:0]                resp_dir_o,
    output logic signed [1:0][1:0][ScSumBits-1:0] resp_sum_o,
    output logic        [1:0][1:0][          1:0] resp_invert_o,

    // Commit update
    input  sq_pred_update_t update_i,
    output logic            drop_o,
    output logic            busy_o,
    output logic            aged_o
);

  localparam int unsigned Tables = ScTables + 1;
  localparam int unsigned BiasTable = 0;
  localparam int unsigned BankBits = $clog2(Cfg.PredBanks);
  localparam int unsigned RowBits = $clog2(Cfg.ScRows);
  localparam int unsigned BiasIndexBits = RowBits + BankBits;
  localparam int unsigned TageIndexBits = $clog2(Cfg.TageRows);
  localparam int unsigned CmpBits = ScThresholdBits + 2;

  typedef logic signed [ScCtrBits-1:0] sc_ctr_t;
  typedef logic signed [ScSumBits-1:0] sc_sum_t;
  typedef logic signed [CmpBits-1:0] sc_cmp_t;
  typedef logic [ScThresholdBits-1:0] sc_threshold_t;
  typedef logic signed [ScTcBits-1:0] sc_tc_t;

  localparam sc_threshold_t ThresholdReset = ScThresholdBits'(24);
  localparam sc_threshold_t ThresholdMin = ScThresholdBits'(1);
  localparam sc_threshold_t ThresholdMax = '1;
  localparam sc_tc_t TcMax = {1'b0, {(ScTcBits - 1) {1'b1}}};
  localparam sc_tc_t TcMin = {1'b1, {(ScTcBits - 1) {1'b0}}};

  // Index hashes of a halfword address. A history table takes the index of its TAGE table.
  function automatic logic [BiasIndexBits-1:0] bias_index(input logic [VaddrBits-2:0] addr);
    return BiasIndexBits'(sq_chunk_fold(addr, BiasIndexBits));
  endfunction

  function automatic logic [TageIndexBits-1:0] history_index(
      input logic [VaddrBits-2:0] addr, input logic [TageIndexBits-1:0] fold_idx);
    return TageIndexBits'(sq_chunk_fold(addr, TageIndexBits)) ^ fold_idx;
  endfunction

  // Bank, row and half of every table for one block
  typedef struct packed {
    logic [Tables-1:0][BankBits-1:0] bank;
    logic [Tables-1:0][RowBits-1:0] row;
    logic [ScTables-1:0] half;
  } sc_place_t;

  function automatic sc_place_t place(input logic [VaddrBits-2:0] addr,
                                      input logic [ScTables-1:0][TageIndexBits-1:0] fold_idx);
    sc_place_t result;
    logic [BiasIndexBits-1:0] bias;
    logic [TageIndexBits-1:0] index;
    bias = bias_index(addr);
    result.bank[BiasTable] = bias[BankBits-1:0];
    result.row[BiasTable] = bias[BiasIndexBits-1:BankBits];
    for (int unsigned tbl = 0; tbl < ScTables; tbl++) begin
      index = history_index(addr, fold_idx[tbl]);
      result.bank[tbl+1] = index[BankBits-1:0];
      result.row[tbl+1] = index[BiasIndexBits-1:BankBits];
      result.half[tbl] = ^index[TageIndexBits-1:BiasIndexBits];
    end
    return result;
  endfunction

  // Tables
  logic req_read;
  sc_place_t pred_place;
  sc_place_t upd_place;
  logic [Tables-1:0] table_valid;
  logic [Tables-1:0][1:0][1:0][ScCtrBits-1:0] table_ctr;
  logic [Tables-1:0] change_valid;
  logic [Tables-1:0][1:0] change_column;
  logic [1:0] slot_trains;
  logic [1:0] counters_train;
  logic [Tables-1:0] table_drop;
  logic [Tables-1:0][1:0] table_drop_kill;
  logic [Tables-1:0] table_sweep;
  logic [Tables-1:0] table_aged;

  logic [ScTables-1:0][TageIndexBits-1:0] pred_fold_idx;
  logic [ScTables-1:0][TageIndexBits-1:0] upd_fold_idx;

  always_comb begin
    for (int unsigned tbl = 0; tbl < ScTables; tbl++) begin
      pred_fold_idx[tbl] = req_hist_i.idx[tbl][TageIndexBits-1:0];
      upd_fold_idx[tbl]  = update_i.meta.hist.idx[tbl][TageIndexBits-1:0];
    end
  end

  assign req_read   = req_valid_i && enable_i;
  assign pred_place = place(req_pc_i[VaddrBits-1:1], pred_fold_idx);
  assign upd_place  = place(update_i.pc[VaddrBits-1:1], upd_fold_idx);

  for (genvar tbl = 0; tbl < Tables; tbl++) begin : g_table
    sq_sc_table #(
        .Cfg(Cfg)
    ) u_table (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_valid_i (req_read),
        .req_kill_i  (req_kill_i),
        .req_bank_i  (pred_place.bank[tbl]),
        .req_row_i   (pred_place.row[tbl]),
        .resp_valid_o(table_valid[tbl]),
        .resp_ctr_o  (table_ctr[tbl]),
        .upd_valid_i (change_valid[tbl]),
        .upd_bank_i  (upd_place.bank[tbl]),
        .upd_row_i   (upd_place.row[tbl]),
        .upd_train_i (counters_train),
        .upd_column_i(change_column[tbl]),
        .upd_taken_i (update_i.br_taken),
        .upd_drop_o  (table_drop[tbl]),
        .upd_drop_kill_o(table_drop_kill[tbl]),
        .sweep_o     (table_sweep[tbl]),
        .aged_o      (table_aged[tbl])
    );
  end

  assign busy_o = |table_sweep;
  assign aged_o = |table_aged;

  // Drops are reported a cycle late, as TAGE reports its own. The late kill picks last, because
  // the back-end redirect arrives late.
  logic drop_q;
  logic [1:0] drop_kill;

  always_comb begin
    drop_kill = '0;
    for (int unsigned tbl = 0; tbl < Tables; tbl++) drop_kill = drop_kill | table_drop_kill[tbl];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= req_kill_i ? drop_kill[1] : drop_kill[0];
    end
  end

  assign drop_o = drop_q;

  // S1 half select of the history tables
  logic [ScTables-1:0] resp_half_q;
  logic [ScTables-1:0] resp_half;

  // Late kill last, because the back-end redirect arrives late
  assign resp_half = (req_read && !busy_o) ? pred_place.half : resp_half_q;

  always_ff @(posedge clk_i) begin
    if (!req_kill_i) resp_half_q <= resp_half;
  end

  assign resp_valid_o = table_valid[BiasTable];

  // Threshold and its counter
  sc_threshold_t threshold_q;
  sc_threshold_t threshold_d;
  sc_tc_t tc_q;
  sc_tc_t tc_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= ThresholdReset;
      tc_q <= '0;
    end else begin
      threshold_q <= threshold_d;
      tc_q <= tc_d;
    end
  end

  // S1 sums: each vote is 2c + 1, so four votes add to 2 * (sum of counters) + 4. The bias
  // counter is the only term that depends on TAGE's direction.
  sc_cmp_t weak_bound;
  sc_cmp_t strong_bound;
  logic [1:0][1:0] sum_taken;
  sc_sum_t [1:0][1:0] sum;
  logic [1:0][1:0][1:0] invert;

  assign weak_bound   = sc_cmp_t'({2'b00, threshold_q});
  assign strong_bound = sc_cmp_t'({1'b0, threshold_q, 1'b0});

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      sc_sum_t history_total;
      history_total = '0;
      for (int unsigned tbl = 0; tbl < ScTables; tbl++) begin
        history_total = history_total +
            ScSumBits'(sc_ctr_t'(table_ctr[tbl+1][slot][resp_half_q[tbl]]));
      end

      for (int unsigned dir = 0; dir < 2; dir++) begin
        sc_sum_t total;
        sc_cmp_t wide;
        total = history_total + ScSumBits'(sc_ctr_t'(table_ctr[BiasTable][slot][dir]));
        sum[slot][dir] = (total <<< 1) + sc_sum_t'(4);
        sum_taken[slot][dir] = !sum[slot][dir][ScSumBits-1];

        // A not-taken TAGE direction is inverted by a sum of at least the bound, a taken one by
        // a sum of at most minus the bound
        wide = CmpBits'(sum[slot][dir]);
        if (dir == 0) begin
          invert[slot][dir][0] = wide >= weak_bound;
          invert[slot][dir][1] = wide >= strong_bound;
        end else begin
          invert[slot][dir][0] = wide <= -weak_bound;
          invert[slot][dir][1] = wide <= -strong_bound;
        end
      end
    end
  end

  assign resp_sum_o    = sum;
  assign resp_dir_o    = sum_taken;
  assign resp_invert_o = resp_valid_o ? invert : '0;

  // Commit: a slot trains under TAGE's rule when the corrector read for it. The bias counter is
  // the one of TAGE's direction at prediction, and the history counters are those of the half.
  logic [1:0] tage_taken;
  logic [1:0] sc_taken;
  logic [1:0][ScThresholdBits-1:0] magnitude;
  logic [1:0] unsure;

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      sc_sum_t meta_sum;
      meta_sum = update_i.meta.sc[slot].sum;
      tage_taken[slot] = update_i.meta.tage[slot].taken;
      slot_trains[slot] = update_i.valid && update_i.meta.sc[slot].valid &&
          update_i.pd.cfi[slot].valid && update_i.pd.cfi[slot].kind == SqCfiBranch &&
          update_i.pd.cfi[slot].offset <= update_i.end_offset &&
          update_i.pred_slots[slot].valid &&
          update_i.pred_slots[slot].offset == update_i.pd.cfi[slot].offset;
      sc_taken[slot] = !meta_sum[ScSumBits-1];
      magnitude[slot] = ScThresholdBits'(meta_sum[ScSumBits-1] ? -meta_sum : meta_sum);
    end
  end

  // Threshold training, slot 0 first. Slot 1 compares with the threshold that slot 0 left, and so
  // does its counter training.
  always_comb begin
    threshold_d = threshold_q;
    tc_d = tc_q;
    unsure = '0;
    counters_train = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      logic sc_wrong;
      sc_wrong = sc_taken[slot] != update_i.br_taken[slot];
      unsure[slot] = magnitude[slot] < threshold_d;
      counters_train[slot] = slot_trains[slot] && (sc_wrong || unsure[slot]);

      if (slot_trains[slot] && sc_taken[slot] != tage_taken[slot]) begin
        if (sc_wrong) begin
          if (tc_d == TcMax - 1'b1) begin
            tc_d = '0;
            if (threshold_d != ThresholdMax) threshold_d = threshold_d + 1'b1;
          end else begin
            tc_d = tc_d + 1'b1;
          end
        end else if (unsure[slot]) begin
          if (tc_d == TcMin + 1'b1) begin
            tc_d = '0;
            if (threshold_d != ThresholdMin) threshold_d = threshold_d - 1'b1;
          end else begin
            tc_d = tc_d - 1'b1;
          end
        end
      end
    end
  end

  // One row change per table for the block
  always_comb begin
    for (int unsigned tbl = 0; tbl < Tables; tbl++) begin
      change_valid[tbl] = counters_train != '0;
      if (tbl == BiasTable) begin
        change_column[tbl] = tage_taken;
      end else begin
        change_column[tbl] = {2{upd_place.half[tbl-1]}};
      end
    end
  end

  // Inputs that the corrector does not use: fields of other predictors, and the folds and index
  // bits past TAGE tables 0 to 2
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{
        req_pc_i[0],
        update_i.pc[0],
        req_hist_i.ptr,
        req_hist_i.tag0,
        req_hist_i.tag1,
        update_i.meta.hist.ptr,
        update_i.meta.hist.tag0,
        update_i.meta.hist.tag1,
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
        update_i.meta.loop,
        update_i.meta.ras,
        update_i.meta.sc[0].invert,
        update_i.meta.sc[1].invert
    };
    for (int unsigned slot = 0; slot < 2; slot++) begin
      unused_inputs = unused_inputs ^ (^{
          update_i.meta.tage[slot].provider,
          update_i.meta.tage[slot].ctr,
          update_i.meta.tage[slot].useful,
          update_i.meta.tage[slot].provider_taken,
          update_i.meta.tage[slot].alt_taken,
          update_i.meta.tage[slot].used_alt,
          update_i.meta.tage[slot].free
      });
    end
    for (int unsigned tbl = 0; tbl < MaxTageTables; tbl++) begin
      for (int unsigned pos = 0; pos < MaxTageIdxBits; pos++) begin
        if (tbl >= ScTables || pos >= TageIndexBits) begin
          unused_inputs = unused_inputs ^ req_hist_i.idx[tbl][pos] ^
              update_i.meta.hist.idx[tbl][pos];
        end
      end
    end
  end

  // Assertions
  a_tables_answer_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_valid == '0 || table_valid == '1)
  else $error("corrector tables answered apart");

  a_sweeps_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_sweep == '0 || table_sweep == '1)
  else $error("corrector tables out of step in the reset sweep");

  a_read_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_read && !req_kill_i && !busy_o |=> resp_valid_o)
  else $error("corrector read without a response in the next cycle");

  a_answer_from_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_o |-> $past(
      req_read && !req_kill_i && !busy_o
  ))
  else $error("corrector response without a read");

  a_threshold_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      threshold_q >= ThresholdMin && tc_q != TcMax && tc_q != TcMin)
  else $error("corrector threshold %0d or tc %0d out of range", threshold_q, tc_q);

  // A step restarts tc, and the other slot of the block can then move it by one
  a_threshold_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) threshold_q != $past(
      threshold_q
  ) |-> (threshold_q == $past(
      threshold_q
  ) + 1'b1 || threshold_q == $past(
      threshold_q
  ) - 1'b1) && (tc_q == '0 || tc_q == sc_tc_t'(1) || tc_q == sc_tc_t'(-1)))
  else $error("corrector threshold moved by more than one step or without restarting tc");

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_checks
    for (genvar dir = 0; dir < 2; dir++) begin : g_dir_checks
      a_sum_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          resp_valid_o |-> sum[slot][dir] >= -sc_sum_t'(252) && sum[slot][dir] <= sc_sum_t'(252) &&
          !sum[slot][dir][0])
      else $error("corrector sum %0d out of range", sum[slot][dir]);

      a_invert_disagrees :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          resp_invert_o[slot][dir] != '0 |-> resp_valid_o && resp_dir_o[slot][dir] != 1'(dir))
      else $error("corrector inverted a direction that it agrees with");

      a_strong_needs_weak :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          resp_invert_o[slot][dir][1] |-> resp_invert_o[slot][dir][0])
      else $error("corrector inverted a strong direction and not a weak one");
    end
  end

  a_train_needs_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (counters_train & ~slot_trains) == '0)
  else $error("corrector trained a slot without a read");

  a_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_o |-> !$isunknown(
      {resp_dir_o, resp_sum_o, resp_invert_o}
  ))
  else $error("unknown corrector response");

  a_drop_follows_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (table_drop != '0) == drop_kill[req_kill_i])
  else $error("corrector drop differs from the drop of the kill taken");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        req_valid_i,
        req_kill_i,
        enable_i,
        update_i.valid,
        resp_valid_o,
        resp_invert_o,
        drop_o,
        busy_o,
        aged_o,
        threshold_q,
        tc_q
      }
  ))
  else $error("unknown control on corrector ports");

  a_update_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i.valid |-> !$isunknown(
      {
        update_i.pc,
        update_i.pd,
        update_i.end_offset,
        update_i.br_taken,
        update_i.pred_slots,
        update_i.meta.tage,
        update_i.meta.sc,
        update_i.meta.hist
      }
  ))
  else $error("unknown field in a corrector update");

endmodule
