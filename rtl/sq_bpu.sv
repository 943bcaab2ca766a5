// Next-PC stage, prediction pipeline and redirect arbiter.
// S0 holds the PC, searches the micro-BTB, takes a return's target from the return stack, adds the
// block to the speculative history and return stack, allocates it in the FTQ and reads the BTB,
// bimodal, TAGE and indirect arrays. S0 holds for a cycle in which any array has an aged update,
// so that every such update finds its bank free, but never in the cycle after a redirect or in the
// second cycle after a back-end redirect. S1 turns the array data into the final prediction and
// compares it with S0's, and S2 writes it to the FTQ and overrides S0 when the two differ,
// rebuilding the history and return stack from the block's checkpoint. Every redirect source is
// ranked here.
module sq_bpu
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic      clk_i,
    input logic      rst_ni,
    input sq_vaddr_t boot_pc_i,

    // Redirect sources and broadcast
    input  logic            be_redirect_valid_i,
    input  sq_be_redirect_t be_redirect_i,
    input  sq_pd_redirect_t pd_redirect_i,
    output sq_redirect_t    redirect_o,

    // FTQ allocation (S0)
    output logic        alloc_valid_o,
    output sq_vaddr_t   alloc_pc_o,
    output sq_vaddr_t   alloc_next_pc_o,
    output sq_pred_t    alloc_pred_o,
    input  logic        alloc_ready_i,
    input  sq_ftq_idx_t alloc_idx_i,
    input  logic        alloc_phase_i,

    // Final prediction (S2). s2_live_o is the S2 flop alone, before this cycle's redirect.
    output logic          s2_valid_o,
    output logic          s2_live_o,
    output sq_ftq_idx_t   s2_idx_o,
    output sq_pred_t      s2_pred_o,
    output sq_pred_meta_t s2_meta_o,
    output logic          s2_override_o,

    // Checkpoint of a block named by a back-end or pre-decode redirect, one cycle later
    input logic          restore_valid_i,
    input logic          restore_from_s2_i,
    input sq_hist_cp_t   restore_hist_i,
    input sq_ras_cp_t    restore_ras_i,
    input sq_hist_bits_t restore_bits_i,
    input sq_ras_act_t   restore_act_i,
    input sq_ftq_ptr_t   restore_ptr_i,
    input sq_loop_meta_t restore_loop_i,
    input sq_vaddr_t     restore_pc_i,
    input sq_hw_t        restore_end_i,
    input logic          restore_taken_i,
    input logic          restore_empty_i,

    // Commit updates and controls
    input  sq_pred_update_t update_i,
    input  logic            retire_valid_i,
    input  sq_ftq_ptr_t     retire_ptr_i,
    input  logic            ubtb_enable_i,
    input  logic            btb_enable_i,
    input  logic            bim_enable_i,
    input  logic            tage_enable_i,
    input  logic            ras_enable_i,
    input  logic            ind_enable_i,
    input  logic            sc_enable_i,
    input  logic            loop_enable_i,
    output logic            update_drop_o,

    // Corrector and loop events, a cycle after their update or restore
    output logic [            1:0] sc_invert_right_o,
    output logic [            1:0] sc_invert_wrong_o,
    output logic [            1:0] loop_right_o,
    output logic [            1:0] loop_wrong_o,
    output logic [            1:0] loop_lost_o,
    output logic [LoopEntryBits:0] loop_desync_o
);

  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes);
  localparam int unsigned HwIdxBits = PacketBits - 1;
  localparam int unsigned PacketNumBits = VaddrBits - PacketBits;
  localparam int unsigned UbtbIndexBits = $clog2(Cfg.UbtbEntries);
  localparam int unsigned ScQueueDepth = 2;
  localparam int unsigned BtbUpperBits = VaddrBits - TargetLoBits - 1;
  localparam int unsigned TagChunks = (PacketNumBits + UbtbTagBits - 1) / UbtbTagBits;
  localparam sq_hw_t LastHw = sq_hw_t'(Halfwords - 1);
  localparam sq_hw_t OutsideMask = ~LastHw;
  localparam logic signed [TageCtrBits-1:0] TageCtrMax = {1'b0, {(TageCtrBits - 1) {1'b1}}};
  localparam logic signed [TageCtrBits-1:0] TageCtrMin = {1'b1, {(TageCtrBits - 1) {1'b0}}};

  // The small build keeps only 12 low target bits per micro-BTB slot, to fit its flop budget.
  // A block whose target lies farther away is left to the main BTB and its S2 override.
  localparam int unsigned UbtbLoBits = (Cfg.UbtbEntries >= 32) ? TargetLoBits : 12;
  localparam int unsigned UbtbUpperBits = VaddrBits - UbtbLoBits - 1;

  // Micro-BTB tag: packet number folded into UbtbTagBits, start halfword into the top bits
  function automatic logic [UbtbTagBits-1:0] ubtb_tag(input sq_vaddr_t pc);
    logic [TagChunks*UbtbTagBits-1:0] padded;
    logic [UbtbTagBits-1:0] tag;
    padded = (TagChunks * UbtbTagBits)'(pc[VaddrBits-1:PacketBits]);
    tag = '0;
    for (int i = 0; i < TagChunks; i++) tag = tag ^ padded[i*UbtbTagBits+:UbtbTagBits];
    for (int unsigned pos = 1; pos < PacketBits; pos++) begin
      tag[UbtbTagBits-pos] = tag[UbtbTagBits-pos] ^ pc[pos];
    end
    return tag;
  endfunction

  // History bits of a block: its conditional slots up to the end, taken only at a taken end
  function automatic sq_hist_bits_t pred_bits(input logic taken, input sq_hw_t end_offset,
                                              input sq_br_slot_t [1:0] slots);
    sq_hist_bits_t bits;
    bits = '0;
    for (int s = 0; s < 2; s++) begin
      if (slots[s].valid && slots[s].kind == SqCfiBranch) begin
        bits.bits[bits.count[0]] = taken && (slots[s].offset == end_offset);
        bits.count = bits.count + 1'b1;
      end
    end
    return bits;
  endfunction

  // Kind of the taken end, which is always the last slot inside the block
  function automatic sq_cfi_e end_kind(input logic taken, input sq_br_slot_t [1:0] slots);
    if (!taken) return SqCfiNone;
    return slots[1].valid ? slots[1].kind : slots[0].kind;
  endfunction

  function automatic logic is_return(input sq_cfi_e kind);
    return (kind == SqCfiRet) || (kind == SqCfiRetCall);
  endfunction

  function automatic logic is_indirect(input sq_cfi_e kind);
    return (kind == SqCfiInd) || (kind == SqCfiIndCall);
  endfunction

  // S2 stage and redirect arbiter, whose registers the arrays and the restore read
  logic override_valid;
  logic s2_valid_q;
  sq_ftq_idx_t s2_idx_q;
  sq_pred_t s2_pred_q;
  logic s2_phase_q;
  logic stage;

  // S0: PC register and micro-BTB
  logic s0_valid_q;
  logic s0_fire;
  sq_vaddr_t s0_pc_q;
  sq_vaddr_t s0_pc;
  sq_vaddr_t s0_next_pc;

  logic ubtb_hit;
  logic [UbtbIndexBits-1:0] ubtb_index;
  sq_pred_t ubtb_pred;
  logic [UbtbLoBits-1:0] ubtb_lo;
  sq_carry_e ubtb_carry;
  sq_vaddr_t ubtb_next_pc;
  logic [VaddrBits-1:1] ubtb_fall_pc;

  // S0 takes the boot PC in the first cycle after reset and holds a block from the next cycle on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s0_valid_q <= 1'b0;
    else s0_valid_q <= 1'b1;
  end

  assign s0_pc = s0_pc_q;

  // Aged updates, all from queue flops. Neither a redirect target nor the block after a back-end
  // redirect's target waits for one, because a straddling target's micro-op comes with that block.
  // Both follow the redirect cycle, which made no prediction read, so an aged update yields its
  // bank at most twice in a row.
  logic btb_aged;
  logic bim_aged;
  logic tage_aged;
  logic sc_aged;
  logic ind_aged;
  logic redirect_q;
  logic be_redirect_q;
  logic be_next_block_q;
  logic update_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_q <= 1'b0;
      be_redirect_q <= 1'b0;
      be_next_block_q <= 1'b0;
    end else begin
      redirect_q <= redirect_o.valid;
      be_redirect_q <= be_redirect_valid_i;
      be_next_block_q <= be_redirect_q;
    end
  end

  assign update_hold = (btb_aged || bim_aged || tage_aged || sc_aged || ind_aged) &&
      !redirect_q && !be_next_block_q;

  assign alloc_valid_o = s0_valid_q && !redirect_o.valid && !update_hold;
  assign alloc_pc_o = s0_pc;
  assign alloc_next_pc_o = s0_next_pc;
  assign alloc_pred_o = ubtb_pred;
  assign s0_fire = alloc_valid_o && alloc_ready_i;

  // Array read request without the back-end redirect, which arrives late and kills the read at the
  // arrays' last gates
  logic s0_request;

  assign s0_request = s0_valid_q && !pd_redirect_i.valid && !override_valid && !update_hold &&
      alloc_ready_i;

  always_ff @(posedge clk_i) begin
    if (!s0_valid_q) s0_pc_q <= boot_pc_i;
    else if (redirect_o.valid) s0_pc_q <= redirect_o.target;
    else if (s0_fire) s0_pc_q <= s0_next_pc;
  end

  // Commit branches for the micro-BTB counters, up to the block end
  sq_br_slot_t [1:0] update_cfi;

  for (genvar c = 0; c < 2; c++) begin : g_update_cfi
    assign update_cfi[c] = '{
            valid: update_i.pd.cfi[c].valid && (update_i.pd.cfi[c].offset <= update_i.end_offset),
            offset: update_i.pd.cfi[c].offset,
            kind: update_i.pd.cfi[c].kind
        };
  end

  // S2 training port of the micro-BTB
  logic ubtb_train;
  logic s2_keep_q;
  logic [UbtbTagBits-1:0] s2_tag_q;
  logic s2_cut_q;
  sq_cfi_e [1:0] s2_kind_q;
  logic [1:0][HwIdxBits-1:0] s2_offset_q;
  logic [1:0][UbtbLoBits-1:0] s2_lo_q;
  sq_carry_e [1:0] s2_carry_q;
  logic [1:0] s2_dir_q;

  sq_ubtb #(
      .Cfg   (Cfg),
      .LoBits(UbtbLoBits)
  ) u_ubtb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (ubtb_enable_i),
      .lookup_pc_i   (s0_pc[VaddrBits-1:1]),
      .lookup_tag_i  (ubtb_tag(s0_pc)),
      .hit_o         (ubtb_hit),
      .hit_index_o   (ubtb_index),
      .pred_o        (ubtb_pred),
      .target_lo_o   (ubtb_lo),
      .target_carry_o(ubtb_carry),
      .next_pc_o     (ubtb_next_pc),
      .fall_pc_o     (ubtb_fall_pc),
      .train_valid_i (ubtb_train),
      .train_keep_i  (s2_keep_q),
      .train_tag_i   (s2_tag_q),
      .train_cut_i   (s2_cut_q),
      .train_kind_i  (s2_kind_q),
      .train_offset_i(s2_offset_q),
      .train_lo_i    (s2_lo_q),
      .train_carry_i (s2_carry_q),
      .train_dir_i   (s2_dir_q),
      .update_valid_i(update_i.valid),
      .update_tag_i  (ubtb_tag(update_i.pc)),
      .update_cfi_i  (update_cfi),
      .update_taken_i(update_i.br_taken)
  );

  // Speculative history and return stack. An override rebuilds them in its own cycle from S2's
  // checkpoint, and a back-end or pre-decode redirect one cycle later from the FTQ's.
  //
  // The restore is built from S2's override flop alone, because the back-end redirect arrives
  // late. When that redirect or a pre-decode one outranks the override, the cancel keeps both
  // units as they stand, which is what the arbitrated restore would have done.
  logic override_win;
  logic override_lost;
  logic restore;
  sq_hist_cp_t restore_hist;
  sq_hist_bits_t restore_bits;
  sq_ras_cp_t restore_ras;
  sq_ras_act_t restore_act;
  sq_hist_cp_t hist_cur;
  sq_hist_bits_t s0_bits;
  sq_ras_cp_t ras_cur;
  sq_ras_act_t s0_act;
  logic ras_top_valid;
  sq_vaddr_t ras_top;
  sq_pred_meta_t s2_meta;
  sq_hist_bits_t s2_bits;
  sq_ras_act_t s2_act_q;

  assign override_win = redirect_o.valid && (redirect_o.src == SqSrcOverride);
  assign override_lost = override_valid && (be_redirect_valid_i || pd_redirect_i.valid);
  assign restore = override_valid || restore_valid_i;
  assign restore_hist = (override_valid || restore_from_s2_i) ? s2_meta.hist : restore_hist_i;
  assign restore_ras = (override_valid || restore_from_s2_i) ? s2_meta.ras : restore_ras_i;
  assign restore_bits = override_valid ? s2_bits : restore_bits_i;
  assign restore_act = override_valid ? s2_act_q : restore_act_i;

  assign s0_bits = pred_bits(ubtb_pred.taken, ubtb_pred.end_offset, ubtb_pred.slots);
  assign s0_act.op = sq_ras_op(end_kind(ubtb_pred.taken, ubtb_pred.slots));
  assign s0_act.push = ubtb_fall_pc;

  sq_hist #(
      .Cfg(Cfg)
  ) u_hist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cur_o         (hist_cur),
      .s0_fire_i     (s0_fire),
      .s0_bits_i     (s0_bits),
      .restore_i     (restore),
      .restore_cp_i  (restore_hist),
      .restore_bits_i(restore_bits),
      .cancel_i      (override_lost)
  );

  sq_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .top_valid_o  (ras_top_valid),
      .top_o        (ras_top),
      .cur_o        (ras_cur),
      .s0_fire_i    (s0_fire),
      .s0_act_i     (s0_act),
      .restore_i    (restore),
      .restore_cp_i (restore_ras),
      .restore_act_i(restore_act),
      .cancel_i     (override_lost)
  );

  // A predicted return takes the stack's top. The select sits last, after the micro-BTB search
  // and the stack's restore, because both arrive late.
  logic s0_use_ras;

  assign s0_use_ras = ras_enable_i && ras_top_valid && is_return(
      end_kind(ubtb_pred.taken, ubtb_pred.slots)
  );
  assign s0_next_pc = s0_use_ras ? ras_top : ubtb_next_pc;

  // Main BTB and bimodal arrays, read in S0
  logic btb_resp_valid;
  logic btb_resp_hit;
  logic [1:0] btb_resp_way;
  sq_btb_entry_t btb_resp_entry;
  logic btb_drop;
  logic btb_busy;
  logic bim_resp_valid;
  logic [Halfwords-1:0] bim_resp_p;
  logic [Halfwords-1:0] bim_resp_h;
  sq_hw_t [1:0] bim_resp_offset;
  logic [1:0][BimWriteCountBits-1:0] bim_resp_writes;
  logic bim_drop;
  logic bim_busy;

  sq_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (btb_enable_i),
      .req_valid_i (s0_request),
      .req_kill_i  (be_redirect_valid_i),
      .req_pc_i    (s0_pc),
      .resp_valid_o(btb_resp_valid),
      .resp_hit_o  (btb_resp_hit),
      .resp_way_o  (btb_resp_way),
      .resp_entry_o(btb_resp_entry),
      .update_i    (update_i),
      .drop_o      (btb_drop),
      .busy_o      (btb_busy),
      .aged_o      (btb_aged)
  );

  sq_bim #(
      .Cfg(Cfg)
  ) u_bim (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (bim_enable_i),
      .req_valid_i  (s0_request),
      .req_kill_i   (be_redirect_valid_i),
      .req_pc_i     (s0_pc),
      .resp_valid_o (bim_resp_valid),
      .resp_p_o     (bim_resp_p),
      .resp_h_o     (bim_resp_h),
      .resp_offset_i(bim_resp_offset),
      .resp_writes_o(bim_resp_writes),
      .update_i     (update_i),
      .drop_o       (bim_drop),
      .busy_o       (bim_busy),
      .aged_o       (bim_aged)
  );

  // TAGE and indirect tables, read in S0 with the history before the block
  logic tage_resp_valid;
  logic [1:0] tage_resp_taken;
  sq_tage_meta_t tage_resp_meta;
  logic tage_drop;
  logic tage_busy;
  logic [1:0] btb_dir;
  logic ind_resp_valid;
  logic ind_resp_hit;
  sq_vaddr_t ind_resp_target;
  sq_ind_meta_t ind_resp_meta;
  logic ind_drop;
  logic ind_busy;

  sq_tage #(
      .Cfg(Cfg)
  ) u_tage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (tage_enable_i),
      .req_valid_i (s0_request),
      .req_kill_i  (be_redirect_valid_i),
      .req_pc_i    (s0_pc),
      .req_hist_i  (hist_cur),
      .resp_valid_o(tage_resp_valid),
      .base_taken_i(btb_dir),
      .resp_taken_o(tage_resp_taken),
      .resp_meta_o (tage_resp_meta),
      .update_i    (update_i),
      .drop_o      (tage_drop),
      .busy_o      (tage_busy),
      .aged_o      (tage_aged)
  );

  logic sc_resp_valid;
  logic [1:0][1:0] sc_resp_dir;
  logic signed [1:0][1:0][ScSumBits-1:0] sc_resp_sum;
  logic [1:0][1:0][1:0] sc_resp_invert;
  logic sc_drop;
  logic sc_busy;

  // The corrector's update queues hold two entries, to keep the loop predictor and the corrector
  // within their flop budget
  function automatic sq_cfg_t corrector_cfg(input sq_cfg_t cfg);
    sq_cfg_t result;
    result = cfg;
    result.UpdQueueDepth = ScQueueDepth;
    return result;
  endfunction

  localparam sq_cfg_t ScCfg = corrector_cfg(Cfg);

  sq_sc #(
      .Cfg(ScCfg)
  ) u_sc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (sc_enable_i),
      .req_valid_i  (s0_request),
      .req_kill_i   (be_redirect_valid_i),
      .req_pc_i     (s0_pc),
      .req_hist_i   (hist_cur),
      .resp_valid_o (sc_resp_valid),
      .resp_dir_o   (sc_resp_dir),
      .resp_sum_o   (sc_resp_sum),
      .resp_invert_o(sc_resp_invert),
      .update_i     (update_i),
      .drop_o       (sc_drop),
      .busy_o       (sc_busy),
      .aged_o       (sc_aged)
  );

  sq_ind #(
      .Cfg(Cfg)
  ) u_ind (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (ind_enable_i),
      .req_valid_i  (s0_request),
      .req_kill_i   (be_redirect_valid_i),
      .req_pc_i     (s0_pc),
      .req_hist_i   (hist_cur),
      .resp_valid_o (ind_resp_valid),
      .resp_hit_o   (ind_resp_hit),
      .resp_target_o(ind_resp_target),
      .resp_meta_o  (ind_resp_meta),
      .update_i     (update_i),
      .drop_o       (ind_drop),
      .busy_o       (ind_busy),
      .aged_o       (ind_aged)
  );

  // TAGE and the corrector report their drops a cycle late, so the others are delayed to match and an update dropped
  // by several arrays counts once
  logic other_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_drop_q <= 1'b0;
    end else begin
      other_drop_q <= btb_drop || bim_drop || ind_drop;
    end
  end

  assign update_drop_o = other_drop_q || tage_drop || sc_drop;

  // S1 registers
  logic s1_valid_q;
  logic [VaddrBits-1:1] s1_pc_q;
  sq_ftq_idx_t s1_idx_q;
  logic s1_phase_q;
  sq_pred_t s1_s0_pred_q;
  logic [UbtbLoBits-1:0] s1_s0_lo_q;
  sq_carry_e s1_s0_carry_q;
  logic s1_ubtb_hit_q;
  logic [UbtbIndexBits-1:0] s1_ubtb_index_q;
  sq_hist_cp_t s1_hist_q;
  sq_ras_cp_t s1_ras_q;
  logic s1_ras_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= s0_fire;
  end

  always_ff @(posedge clk_i) begin
    if (s0_fire) begin
      s1_pc_q <= s0_pc[VaddrBits-1:1];
      s1_idx_q <= alloc_idx_i;
      s1_phase_q <= alloc_phase_i;
      s1_s0_pred_q <= ubtb_pred;
      s1_s0_lo_q <= ubtb_lo;
      s1_s0_carry_q <= ubtb_carry;
      s1_ubtb_hit_q <= ubtb_hit;
      s1_ubtb_index_q <= ubtb_index;
      s1_hist_q <= hist_cur;
      s1_ras_q <= ras_cur;
      s1_ras_enable_q <= ras_enable_i;
    end
  end

  // S1: final prediction from the array data
  sq_hw_t s1_start;
  logic arrays_ready;
  logic btb_hit;
  logic bim_valid;
  sq_br_slot_t [1:0] btb_slots;
  logic [1:0] final_dir;
  sq_pred_t final_pred;
  logic final_taken_slot;

  assign s1_start = sq_hw_t'(s1_pc_q[PacketBits-1:1]);
  assign arrays_ready = !btb_busy && !bim_busy && !tage_busy && !sc_busy && !ind_busy;
  assign btb_hit = arrays_ready && btb_resp_valid && btb_resp_hit;
  assign bim_valid = arrays_ready && bim_resp_valid;

  // Final direction of each slot. The loop and corrector outcomes are settled for both TAGE
  // directions and confidence classes, so that TAGE's late result only selects among four.
  logic [Halfwords-1:0] loop_hw_use;
  logic [Halfwords-1:0] loop_hw_conf;
  logic [Halfwords-1:0] loop_hw_dir;
  logic [1:0] loop_ok;
  logic [1:0] loop_use;
  logic [1:0] loop_dir;
  logic [1:0] tage_dir;
  logic [1:0] tage_strong;
  logic [1:0][1:0][1:0] dir_choice;
  logic [1:0] sc_invert;
  logic [1:0] other_dir;

  for (genvar s = 0; s < 2; s++) begin : g_btb_slot
    assign btb_slots[s] = '{
            valid: btb_hit && btb_resp_entry.slots[s].valid,
            offset: btb_resp_entry.slots[s].offset,
            kind: btb_resp_entry.slots[s].kind
        };
    assign btb_dir[s] = bim_valid && bim_resp_p[btb_resp_entry.slots[s].offset[HwIdxBits-1:0]];

    // The loop predictor's halfword results need only a select by the slot offset here
    assign loop_ok[s] = btb_slots[s].valid && (btb_slots[s].kind == SqCfiBranch) &&
        ((btb_slots[s].offset & OutsideMask) == '0);
    assign loop_dir[s] = loop_hw_dir[btb_slots[s].offset[HwIdxBits-1:0]];

    for (genvar d = 0; d < 2; d++) begin : g_dir
      for (genvar c = 0; c < 2; c++) begin : g_class
        assign dir_choice[s][d][c] = loop_use[s] ? loop_dir[s] :
            ((d != 0) ^ (sc_resp_valid && sc_resp_invert[s][d][c]));
      end
    end

    // Without TAGE the base direction stands in, as a weak one
    assign tage_dir[s] = tage_resp_valid ? tage_resp_taken[s] : btb_dir[s];
    assign tage_strong[s] = tage_resp_valid && (tage_resp_meta[s].provider != '0) &&
        !tage_resp_meta[s].used_alt &&
        ((tage_resp_meta[s].ctr == TageCtrMax) || (tage_resp_meta[s].ctr == TageCtrMin));
    assign final_dir[s] = dir_choice[s][tage_dir[s]][tage_strong[s]];
    assign sc_invert[s] = sc_resp_valid && sc_resp_invert[s][tage_dir[s]][tage_strong[s]];
    assign other_dir[s] = tage_dir[s] ^ sc_invert[s];
  end

  // A confident loop entry on slot 0 wins over one on slot 1
  assign loop_use[0] = loop_ok[0] && loop_hw_use[btb_slots[0].offset[HwIdxBits-1:0]];
  assign loop_use[1] = loop_ok[1] && loop_hw_use[btb_slots[1].offset[HwIdxBits-1:0]] &&
      !(loop_ok[0] && loop_hw_conf[btb_slots[0].offset[HwIdxBits-1:0]]);

  // Loop predictor. A new entry takes the youngest allocated block, the one before S0's pointer,
  // as its marker. The S2 block advances unless a back-end or pre-decode redirect squashes it or
  // names it, in which case its restore follows.
  sq_ftq_ptr_t youngest_ptr;
  sq_loop_meta_t s2_loop_meta;
  logic [1:0] loop_right;
  logic [1:0] loop_wrong;
  logic [1:0] loop_lost;
  logic [LoopEntryBits:0] loop_desync;

  always_comb begin
    youngest_ptr.phase = alloc_phase_i;
    youngest_ptr.idx = alloc_idx_i - 1'b1;
    if (alloc_idx_i == '0) begin
      youngest_ptr.phase = !alloc_phase_i;
      youngest_ptr.idx = FtqIdxBits'(Cfg.FtqEntries - 1);
    end
  end

  sq_loop #(
      .Cfg(Cfg)
  ) u_loop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (loop_enable_i),
      .lookup_valid_i (s1_valid_q),
      .lookup_pc_i    ({s1_pc_q, 1'b0}),
      .lookup_use_o   (loop_hw_use),
      .lookup_conf_o  (loop_hw_conf),
      .lookup_dir_o   (loop_hw_dir),
      .stage_i        (s1_valid_q && !redirect_o.valid),
      .forward_valid_i(s2_valid_q),
      .advance_valid_i(s2_valid_q && !be_redirect_valid_i && !pd_redirect_i.valid),
      .s2_ptr_i       ('{phase: s2_phase_q, idx: s2_idx_q}),
      .s2_pred_i      (s2_pred_q),
      .s2_meta_o      (s2_loop_meta),
      .restore_valid_i(restore_valid_i),
      .restore_ptr_i  (restore_ptr_i),
      .restore_meta_i (restore_from_s2_i ? s2_meta.loop : restore_loop_i),
      .restore_pc_i   (restore_pc_i),
      .restore_end_i  (restore_end_i),
      .restore_taken_i(restore_taken_i),
      .restore_empty_i(restore_empty_i),
      .retire_valid_i (retire_valid_i),
      .retire_ptr_i   (retire_ptr_i),
      .update_i       (update_i),
      .youngest_ptr_i (youngest_ptr),
      .perf_right_o   (loop_right),
      .perf_wrong_o   (loop_wrong),
      .perf_lost_o    (loop_lost),
      .perf_desync_o  (loop_desync)
  );

  sq_bpu_slot_sel #(
      .Cfg(Cfg)
  ) u_final_sel (
      .start_i     (s1_start),
      .cut_i       (btb_hit && btb_resp_entry.cut),
      .slots_i     (btb_slots),
      .dir_i       (final_dir),
      .pred_o      (final_pred),
      .taken_slot_o(final_taken_slot)
  );

  // S1: slot targets, with the block PC's carry adders off the SRAM path
  logic [BtbUpperBits-1:0] btb_upper;
  logic [BtbUpperBits-1:0] btb_upper_inc;
  logic [BtbUpperBits-1:0] btb_upper_dec;
  sq_vaddr_t [1:0] slot_target;

  assign btb_upper = s1_pc_q[VaddrBits-1:TargetLoBits+1];
  assign btb_upper_inc = btb_upper + 1'b1;
  assign btb_upper_dec = btb_upper - 1'b1;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      unique case (btb_resp_entry.slots[s].target.carry)
        SqCarryInc: slot_target[s][VaddrBits-1:TargetLoBits+1] = btb_upper_inc;
        SqCarryDec: slot_target[s][VaddrBits-1:TargetLoBits+1] = btb_upper_dec;
        default: slot_target[s][VaddrBits-1:TargetLoBits+1] = btb_upper;
      endcase
      slot_target[s][TargetLoBits:0] = {btb_resp_entry.slots[s].target.lo, 1'b0};
    end
  end

  // S1: final next PC
  logic [PacketNumBits-1:0] s1_packet;
  logic [PacketNumBits-1:0] s1_packet_inc;
  sq_vaddr_t final_target;
  sq_vaddr_t final_fall_pc;
  sq_vaddr_t final_next_pc;

  assign s1_packet = s1_pc_q[VaddrBits-1:PacketBits];
  assign s1_packet_inc = s1_packet + 1'b1;
  sq_cfi_e final_kind;
  logic s1_ras_valid;

  assign final_kind   = end_kind(final_pred.taken, final_pred.slots);
  assign s1_ras_valid = s1_ras_enable_q && (s1_ras_q.depth != '0);

  always_comb begin
    if (is_return(final_kind) && s1_ras_valid) final_target = {s1_ras_q.top, 1'b0};
    else if (is_indirect(final_kind) && ind_resp_valid && ind_resp_hit)
      final_target = ind_resp_target;
    else final_target = slot_target[final_taken_slot];
  end
  assign final_fall_pc = (final_pred.end_offset == LastHw) ? {s1_packet_inc, PacketBits'(0)} :
      {s1_packet, HwIdxBits'(final_pred.end_offset + 1'b1), 1'b0};
  assign final_next_pc = final_pred.taken ? final_target : final_fall_pc;

  // S1: S0's target in full, and the comparison that raises an override
  logic [UbtbUpperBits-1:0] ubtb_upper;
  logic [UbtbUpperBits-1:0] ubtb_upper_inc;
  logic [UbtbUpperBits-1:0] ubtb_upper_dec;
  sq_vaddr_t s0_target;
  logic mismatch;

  assign ubtb_upper = s1_pc_q[VaddrBits-1:UbtbLoBits+1];
  assign ubtb_upper_inc = ubtb_upper + 1'b1;
  assign ubtb_upper_dec = ubtb_upper - 1'b1;

  always_comb begin
    unique case (s1_s0_carry_q)
      SqCarryInc: s0_target[VaddrBits-1:UbtbLoBits+1] = ubtb_upper_inc;
      SqCarryDec: s0_target[VaddrBits-1:UbtbLoBits+1] = ubtb_upper_dec;
      default: s0_target[VaddrBits-1:UbtbLoBits+1] = ubtb_upper;
    endcase
    s0_target[UbtbLoBits:0] = {s1_s0_lo_q, 1'b0};
    // S0 took a return's target from the top that the block's checkpoint holds
    if (is_return(end_kind(s1_s0_pred_q.taken, s1_s0_pred_q.slots)) && s1_ras_valid)
      s0_target = {s1_ras_q.top, 1'b0};
  end

  // The slot behind a taken end does not raise an override. It is only a hint for the repair
  // of a false hit, and the micro-BTB's counters often disagree with TAGE there.
  sq_pred_t final_compared;
  sq_pred_t s0_compared;

  always_comb begin
    final_compared = final_pred;
    final_compared.behind_taken = 1'b0;
    final_compared.behind_offset = '0;
    s0_compared = s1_s0_pred_q;
    s0_compared.behind_taken = 1'b0;
    s0_compared.behind_offset = '0;
  end

  assign mismatch = (final_compared != s0_compared) ||
      (final_pred.taken && (final_target != s0_target));

  // S1: micro-BTB copy of the BTB entry. A slot whose target is out of the micro-BTB's reach is
  // left out, and the main BTB overrides the block when that slot matters.
  sq_cfi_e [1:0] train_kind;
  logic [1:0][HwIdxBits-1:0] train_offset;
  logic [1:0][UbtbLoBits-1:0] train_lo;
  sq_carry_e [1:0] train_carry;
  logic [1:0] train_fits;
  logic train_keep;

  if (UbtbLoBits == TargetLoBits) begin : g_train_same
    always_comb begin
      for (int s = 0; s < 2; s++) begin
        train_lo[s] = btb_resp_entry.slots[s].target.lo;
        unique case (btb_resp_entry.slots[s].target.carry)
          SqCarryInc: train_carry[s] = SqCarryInc;
          SqCarryDec: train_carry[s] = SqCarryDec;
          default: train_carry[s] = SqCarrySame;
        endcase
        train_fits[s] = 1'b1;
      end
    end
  end else begin : g_train_narrow
    always_comb begin
      for (int s = 0; s < 2; s++) begin
        train_lo[s]   = slot_target[s][UbtbLoBits:1];
        train_fits[s] = 1'b1;
        if (slot_target[s][VaddrBits-1:UbtbLoBits+1] == ubtb_upper_inc) train_carry[s] = SqCarryInc;
        else if (slot_target[s][VaddrBits-1:UbtbLoBits+1] == ubtb_upper_dec) begin
          train_carry[s] = SqCarryDec;
        end else begin
          train_carry[s] = SqCarrySame;
          train_fits[s]  = slot_target[s][VaddrBits-1:UbtbLoBits+1] == ubtb_upper;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      if (btb_slots[s].valid && ((btb_slots[s].offset & OutsideMask) == '0) && train_fits[s]) begin
        train_kind[s] = btb_slots[s].kind;
      end else begin
        train_kind[s] = SqCfiNone;
      end
      train_offset[s] = btb_slots[s].offset[HwIdxBits-1:0];
    end
  end

  assign train_keep = (train_kind[0] != SqCfiNone) || (train_kind[1] != SqCfiNone);

  // Other predictors' direction of each slot of the final prediction, which packs a lone slot 1
  // into slot 0
  logic [1:0] final_other_dir;

  assign final_other_dir[0] = (final_pred.slots[0].offset == btb_slots[0].offset) ?
      other_dir[0] : other_dir[1];
  assign final_other_dir[1] = other_dir[1];

  // S1: metadata for the FTQ, all but the loop predictor's, which S2 forms
  typedef struct packed {
    sq_btb_meta_t  btb;
    sq_bim_meta_t  bim;
    sq_ubtb_meta_t ubtb;
    sq_tage_meta_t tage;
    sq_ind_meta_t  ind;
    sq_sc_meta_t   sc;
    sq_hist_cp_t   hist;
    sq_ras_cp_t    ras;
    logic [1:0]    loop_other_dir;
  } s2_meta_t;

  s2_meta_t final_meta;

  for (genvar s = 0; s < 2; s++) begin : g_bim_resp_offset
    assign bim_resp_offset[s] = final_pred.slots[s].offset;
  end

  always_comb begin
    final_meta = '0;
    final_meta.btb.hit = btb_hit;
    final_meta.btb.way = btb_hit ? btb_resp_way : '0;
    for (int s = 0; s < 2; s++) begin
      final_meta.bim.valid[s] = bim_valid && final_pred.slots[s].valid;
      final_meta.bim.p[s] = final_meta.bim.valid[s] &&
          bim_resp_p[final_pred.slots[s].offset[HwIdxBits-1:0]];
      final_meta.bim.h[s] = final_meta.bim.valid[s] &&
          bim_resp_h[final_pred.slots[s].offset[HwIdxBits-1:0]];
      final_meta.bim.writes[s] = final_meta.bim.valid[s] ? bim_resp_writes[s] : '0;
    end
    final_meta.ubtb.hit = s1_ubtb_hit_q;
    final_meta.ubtb.index[UbtbIndexBits-1:0] = s1_ubtb_index_q;
    final_meta.tage = tage_resp_meta;
    for (int s = 0; s < 2; s++) begin
      final_meta.sc[s].valid = sc_resp_valid;
      final_meta.sc[s].invert = sc_invert[s];
      final_meta.sc[s].sum = sc_resp_sum[s][tage_dir[s]];
    end
    final_meta.ind = ind_resp_meta;
    final_meta.hist = s1_hist_q;
    final_meta.ras = s1_ras_q;
    final_meta.loop_other_dir = final_other_dir;
  end

  // S2 stage: the final prediction and S1's metadata registered, the override, and the arbiter
  s2_meta_t s2_meta_q;
  logic s2_train;

  sq_bpu_s2 #(
      .Cfg   (Cfg),
      .meta_t(s2_meta_t)
  ) u_s2 (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .be_redirect_valid_i(be_redirect_valid_i),
      .be_redirect_i      (be_redirect_i),
      .pd_redirect_i      (pd_redirect_i),
      .redirect_o         (redirect_o),
      .s1_valid_i         (s1_valid_q),
      .s1_idx_i           (s1_idx_q),
      .s1_phase_i         (s1_phase_q),
      .s1_pred_i          (final_pred),
      .s1_next_pc_i       (final_next_pc),
      .s1_meta_i          (final_meta),
      .s1_mismatch_i      (mismatch),
      .s1_act_i           ('{op: sq_ras_op(final_kind), push: final_fall_pc[VaddrBits-1:1]}),
      .s2_valid_o         (s2_valid_o),
      .s2_live_o          (s2_valid_q),
      .s2_idx_o           (s2_idx_q),
      .s2_phase_o         (s2_phase_q),
      .s2_pred_o          (s2_pred_q),
      .s2_meta_o          (s2_meta_q),
      .s2_act_o           (s2_act_q),
      .s2_override_o      (override_valid),
      .s2_train_o         (s2_train)
  );

  // Micro-BTB training copy, loaded with S2
  assign stage = s1_valid_q && !redirect_o.valid;

  always_ff @(posedge clk_i) begin
    if (stage) begin
      s2_keep_q <= train_keep;
      s2_tag_q <= ubtb_tag({s1_pc_q, 1'b0});
      s2_cut_q <= btb_hit && btb_resp_entry.cut;
      s2_kind_q <= train_kind;
      s2_offset_q <= train_offset;
      s2_lo_q <= train_lo;
      s2_carry_q <= train_carry;
      s2_dir_q <= final_dir;
    end
  end

  assign s2_bits = pred_bits(s2_pred_q.taken, s2_pred_q.end_offset, s2_pred_q.slots);

  always_comb begin
    s2_meta.btb = s2_meta_q.btb;
    s2_meta.bim = s2_meta_q.bim;
    s2_meta.ubtb = s2_meta_q.ubtb;
    s2_meta.tage = s2_meta_q.tage;
    s2_meta.ind = s2_meta_q.ind;
    s2_meta.sc = s2_meta_q.sc;
    s2_meta.loop = s2_loop_meta;
    s2_meta.loop.other_dir = s2_loop_meta.hit[s2_loop_meta.slot] &&
        s2_meta_q.loop_other_dir[s2_loop_meta.slot];
    s2_meta.hist = s2_meta_q.hist;
    s2_meta.ras = s2_meta_q.ras;
  end

  assign s2_live_o = s2_valid_q;
  assign s2_idx_o = s2_idx_q;
  assign s2_pred_o = s2_pred_q;
  assign s2_override_o = override_valid;
  assign s2_meta_o = s2_meta;
  assign ubtb_train = s2_train;

  // Committed slots whose direction the corrector inverted, unless the loop predictor gave it.
  // The loop metadata names a slot of the prediction, so its branch is found by offset.
  sq_br_slot_t loop_used_slot;
  logic [1:0] sc_counted;
  logic [1:0] sc_right;
  logic [1:0] sc_right_q;
  logic [1:0] sc_wrong_q;
  logic loop_right_q;
  logic loop_wrong_q;
  logic loop_lost_q;
  logic [LoopEntryBits:0] loop_desync_q;

  assign loop_used_slot = update_i.pred_slots[update_i.meta.loop.slot];

  for (genvar s = 0; s < 2; s++) begin : g_sc_event
    assign sc_counted[s] = update_i.valid && update_i.pd.cfi[s].valid &&
        (update_i.pd.cfi[s].kind == SqCfiBranch) &&
        (update_i.pd.cfi[s].offset <= update_i.end_offset) && update_i.pred_slots[s].valid &&
        (update_i.pred_slots[s].offset == update_i.pd.cfi[s].offset) &&
        update_i.meta.sc[s].invert &&
        !(update_i.meta.loop.used && loop_used_slot.valid &&
          (loop_used_slot.offset == update_i.pd.cfi[s].offset));
    assign sc_right[s] = (update_i.meta.tage[s].taken != update_i.br_taken[s]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_right_q <= '0;
      sc_wrong_q <= '0;
      loop_right_q <= '0;
      loop_wrong_q <= '0;
      loop_lost_q <= '0;
      loop_desync_q <= '0;
    end else begin
      sc_right_q <= sc_counted & sc_right;
      sc_wrong_q <= sc_counted & ~sc_right;
      loop_right_q <= loop_right != '0;
      loop_wrong_q <= loop_wrong != '0;
      loop_lost_q <= loop_lost != '0;
      loop_desync_q <= loop_desync;
    end
  end

  assign sc_invert_right_o = sc_right_q;
  assign sc_invert_wrong_o = sc_wrong_q;
  // A block has at most one loop-predicted branch, so one flop each carries the loop events
  assign loop_right_o = {1'b0, loop_right_q};
  assign loop_wrong_o = {1'b0, loop_wrong_q};
  assign loop_lost_o = {1'b0, loop_lost_q};
  assign loop_desync_o = loop_desync_q;

  // The invert bits already hold the corrector's direction against TAGE's
  logic unused_sc_dir;
  assign unused_sc_dir = ^sc_resp_dir;

  // Tag bits of the BTB response are checked inside the BTB
  logic unused_btb_tag;
  assign unused_btb_tag = ^btb_resp_entry.tag;

  logic unused_loop_kind;
  assign unused_loop_kind = ^loop_used_slot.kind;

  // Assertions
  a_valids_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {alloc_valid_o, s2_valid_o, redirect_o.valid, s1_valid_q, s2_valid_q}
  ))
  else $error("sq_bpu: unknown valid");

  a_no_alloc_on_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_o.valid |-> !alloc_valid_o)
  else $error("sq_bpu: allocation in a redirect cycle");

  a_alloc_only_s0_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_o |-> s0_valid_q)
  else $error("sq_bpu: allocation without an S0 block");

  a_pipe_empty_after_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_o.valid |=> !s1_valid_q && !s2_valid_q)
  else $error("sq_bpu: S1 or S2 survived a redirect");

  a_s0_end_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_o |-> (alloc_pred_o.end_offset >= sq_hw_t'(s0_pc[PacketBits-1:1])) &&
      ((alloc_pred_o.end_offset & OutsideMask) == '0))
  else $error("sq_bpu: S0 block end outside the block");

  a_restore_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_valid_i |-> !override_win)
  else $error("sq_bpu: an FTQ restore meets an override");

  a_restore_s2_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_valid_i |-> !s2_valid_q)
  else $error("sq_bpu: an FTQ restore while S2 holds a block");

  a_s0_bits_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s0_fire |-> !$isunknown(
      {s0_bits, s0_act.op, hist_cur.ptr, ras_cur.ptr, ras_cur.depth}
  ))
  else $error("sq_bpu: unknown history or return-stack input");

  a_request_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s0_fire == (s0_request && !be_redirect_valid_i))
  else $error("sq_bpu: array request and kill differ from the S0 fire");

  a_hold_for_aged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_hold |-> !s0_fire)
  else $error("sq_bpu: S0 block moved on while an update is aged");

  a_target_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_o.valid |=> !update_hold)
  else $error("sq_bpu: a redirect target held for an aged update");

  a_next_block_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) be_redirect_valid_i |-> ##2 !update_hold)
  else $error("sq_bpu: the block after a back-end redirect target held for an aged update");

  // The history bits take every predicted conditional slot, so no slot may lie behind the end
  for (genvar s = 0; s < 2; s++) begin : g_slot_check
    a_s0_slot_in_block :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_o && alloc_pred_o.slots[s].valid |->
        alloc_pred_o.slots[s].offset <= alloc_pred_o.end_offset)
    else $error("sq_bpu: S0 slot %0d behind the block end", s);
  end

endmodule
