// S2 of the prediction pipeline and the redirect arbiter. S2 registers S1's final prediction and
// the metadata settled in S1, raises an override when S0's prediction differed, and writes the
// block to the FTQ. The arbiter ranks the back end, then pre-decode, then the override.
module sq_bpu_s2
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter type meta_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Redirect sources and broadcast
    input  logic            be_redirect_valid_i,
    input  sq_be_redirect_t be_redirect_i,
    input  sq_pd_redirect_t pd_redirect_i,
    output sq_redirect_t    redirect_o,

    // S1 block and its final prediction
    input logic        s1_valid_i,
    input sq_ftq_idx_t s1_idx_i,
    input logic        s1_phase_i,
    input sq_pred_t    s1_pred_i,
    input sq_vaddr_t   s1_next_pc_i,
    input meta_t       s1_meta_i,
    input logic        s1_mismatch_i,
    input sq_ras_act_t s1_act_i,

    // S2 block. s2_live_o is the S2 flop alone, before this cycle's redirect.
    output logic        s2_valid_o,
    output logic        s2_live_o,
    output sq_ftq_idx_t s2_idx_o,
    output logic        s2_phase_o,
    output sq_pred_t    s2_pred_o,
    output meta_t       s2_meta_o,
    output sq_ras_act_t s2_act_o,
    output logic        s2_override_o,
    output logic        s2_train_o
);

  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam sq_hw_t LastHw = sq_hw_t'(Halfwords - 1);
  localparam sq_hw_t OutsideMask = ~LastHw;

  logic s2_valid_q;
  sq_ftq_idx_t s2_idx_q;
  logic s2_phase_q;
  sq_pred_t s2_pred_q;
  sq_vaddr_t s2_next_pc_q;
  meta_t s2_meta_q;
  logic s2_mismatch_q;
  sq_ras_act_t s2_act_q;
  logic override_valid;
  logic stage_early;
  logic stage;

  // Redirect arbiter
  always_comb begin
    redirect_o = '0;
    if (be_redirect_valid_i) begin
      redirect_o.valid = 1'b1;
      redirect_o.src = SqSrcBackend;
      redirect_o.kind = be_redirect_i.kind;
      redirect_o.ftq_idx = be_redirect_i.ftq_idx;
      redirect_o.offset = be_redirect_i.offset;
      redirect_o.taken = be_redirect_i.taken;
      redirect_o.target = be_redirect_i.target;
    end else if (pd_redirect_i.valid) begin
      redirect_o.valid = 1'b1;
      redirect_o.src = SqSrcPredecode;
      redirect_o.kind = SqRedirMispredict;
      redirect_o.ftq_idx = pd_redirect_i.ftq_idx;
      redirect_o.offset = sq_offset_t'(pd_redirect_i.end_offset);
      redirect_o.taken = pd_redirect_i.taken;
      redirect_o.target = pd_redirect_i.target;
    end else if (override_valid) begin
      redirect_o.valid = 1'b1;
      redirect_o.src = SqSrcOverride;
      redirect_o.kind = SqRedirMispredict;
      redirect_o.ftq_idx = s2_idx_q;
      redirect_o.offset = sq_offset_t'(s2_pred_q.end_offset);
      redirect_o.taken = s2_pred_q.taken;
      redirect_o.target = s2_next_pc_q;
    end
  end

  // S2 registers. The array-side outcome is settled in S1, so that S2 drives the override from
  // flops. They hold through a redirect, so that the restore in the next cycle can still take
  // S2's checkpoint. The back-end redirect arrives late, so it comes into the enable last.
  assign stage_early = s1_valid_i && !pd_redirect_i.valid && !override_valid;
  assign stage = stage_early && !be_redirect_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s2_valid_q <= 1'b0;
    else s2_valid_q <= stage;
  end

  always_ff @(posedge clk_i) begin
    if (stage) begin
      s2_idx_q <= s1_idx_i;
      s2_phase_q <= s1_phase_i;
      s2_pred_q <= s1_pred_i;
      s2_next_pc_q <= s1_next_pc_i;
      s2_meta_q <= s1_meta_i;
      s2_mismatch_q <= s1_mismatch_i;
      s2_act_q <= s1_act_i;
    end
  end

  // S2 outputs. A redirect naming this block keeps its write; any older one squashes it.
  assign override_valid = s2_valid_q && s2_mismatch_q;
  assign s2_valid_o = s2_valid_q && (!redirect_o.valid || (redirect_o.ftq_idx == s2_idx_q));
  assign s2_live_o = s2_valid_q;
  assign s2_idx_o = s2_idx_q;
  assign s2_phase_o = s2_phase_q;
  assign s2_pred_o = s2_pred_q;
  assign s2_meta_o = s2_meta_q;
  assign s2_act_o = s2_act_q;
  assign s2_override_o = override_valid;
  assign s2_train_o = s2_valid_o && s2_mismatch_q;

  // Assertions
  a_redirect_src_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_o.valid |-> !$isunknown(
      {redirect_o.src, redirect_o.ftq_idx, redirect_o.target}
  ))
  else $error("sq_bpu_s2: unknown redirect fields");

  a_backend_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_redirect_valid_i |-> redirect_o.valid && (redirect_o.src == SqSrcBackend))
  else $error("sq_bpu_s2: back-end redirect lost arbitration");

  a_predecode_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !be_redirect_valid_i && pd_redirect_i.valid |-> redirect_o.src == SqSrcPredecode)
  else $error("sq_bpu_s2: pre-decode redirect lost to the override");

  a_override_from_s2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_o.valid && (redirect_o.src == SqSrcOverride) |-> s2_valid_o && s2_mismatch_q)
  else $error("sq_bpu_s2: override without a differing S2 block");

  a_s2_end_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_o |-> (s2_pred_o.end_offset & OutsideMask) == '0)
  else $error("sq_bpu_s2: S2 block end outside the packet");

  // The history bits take every predicted conditional slot, so no slot may lie behind the end
  for (genvar s = 0; s < 2; s++) begin : g_slot_check
    a_s2_slot_in_block :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s2_valid_q && s2_pred_q.slots[s].valid |->
        s2_pred_q.slots[s].offset <= s2_pred_q.end_offset)
    else $error("sq_bpu_s2: S2 slot %0d behind the block end", s);
  end

  a_s2_behind_taken_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s2_pred_q.behind_taken |->
      s2_pred_q.taken && (s2_pred_q.behind_offset > s2_pred_q.end_offset))
  else $error("sq_bpu_s2: S2 keeps a slot that is not behind a taken end");

  a_train_only_s2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_train_o |-> s2_valid_q)
  else $error("sq_bpu_s2: micro-BTB training without an S2 block");

  a_pipe_empty_after_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_o.valid |=> !s2_valid_q)
  else $error("sq_bpu_s2: S2 survived a redirect");

endmodule
