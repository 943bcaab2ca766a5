// F1 to F2 pipeline register.
// It holds the block and packet that F1 selected, so that the SRAM read, tag compare and way
// select of F1 stay apart from pre-decode and the redirect arbiter. A block that a redirect kills
// is dropped here, on the way in or while it waits. When S2 finishes the block that sits here, the
// block takes S2's prediction at once, and an override of it keeps the block instead of fetching
// it again. A block headed for a micro-op cache fill loses that flag when fence.i or an eviction of
// the cache line it was read from meets it here.
module sq_f2_reg
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned FetchBits = Cfg.FetchBytes * 8,
    localparam int unsigned IcWayBits = $clog2(Cfg.IcacheWays),
    localparam int unsigned IcSetBits = $clog2(
        Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.IcacheLineBytes)
    )
) (
    input logic clk_i,
    input logic rst_ni,

    // From F1
    input  logic                            in_valid_i,
    input  sq_fetch_block_t                 in_block_i,
    input  logic            [FetchBits-1:0] in_data_i,
    input  sq_exc_e                         in_exc_i,
    input  logic                            in_build_i,
    input  sq_ppn_t                         in_ppn_i,
    input  logic            [IcWayBits-1:0] in_way_i,
    output logic                            in_ready_o,

    // Fill cancels
    input logic                 build_cancel_i,
    input logic                 evict_valid_i,
    input logic [IcSetBits-1:0] evict_set_i,
    input logic [IcWayBits-1:0] evict_way_i,

    // Redirect broadcast, FTQ order and the S2 result. S2's valid and override come from flops and
    // are not masked by this cycle's redirect.
    input sq_redirect_t redirect_i,
    input sq_ftq_idx_t  ftq_head_i,
    input logic         s2_live_i,
    input logic         s2_override_i,
    input sq_ftq_idx_t  s2_idx_i,
    input sq_pred_t     s2_pred_i,

    // To pre-decode
    output logic                            out_valid_o,
    output sq_fetch_block_t                 out_block_o,
    output logic            [FetchBits-1:0] out_data_o,
    output sq_exc_e                         out_exc_o,
    output logic                            out_build_o,
    output sq_ppn_t                         out_ppn_o,
    output logic            [IcWayBits-1:0] out_way_o,
    input  logic                            out_ready_i
);

  localparam int unsigned LineOffsetBits = $clog2(Cfg.IcacheLineBytes);

  logic live_q;
  logic valid_q;
  sq_fetch_block_t block_q;
  logic [FetchBits-1:0] data_q;
  sq_exc_e exc_q;
  sq_ppn_t ppn_q;
  logic [IcWayBits-1:0] way_q;
  logic take;
  logic in_killed;
  logic held_killed;
  logic adopt;
  logic adopt_target;
  sq_fetch_block_t block_final;

  assign in_ready_o = live_q && (!valid_q || out_ready_i);
  assign take = in_valid_i && in_ready_o;
  assign in_killed = sq_squashes_block(redirect_i, in_block_i.ftq_idx, ftq_head_i, Cfg.FtqEntries);
  assign held_killed = sq_squashes_block(redirect_i, block_q.ftq_idx, ftq_head_i, Cfg.FtqEntries);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (take) valid_q <= !in_killed;
      else if (out_ready_i || held_killed) valid_q <= 1'b0;
    end
  end

  // S2 result for the held block. The selects come from flops, so that a late back-end redirect
  // stays off pre-decode's input. A back-end or pre-decode redirect that beats S2 always names an
  // older block, which squashes the block held here, so whatever it adopted is dropped with it.
  assign adopt = valid_q && s2_live_i && (s2_idx_i == block_q.ftq_idx);
  assign adopt_target = adopt && s2_override_i;

  always_comb begin
    block_final = block_q;
    if (adopt) block_final.pred = s2_pred_i;
    if (adopt_target) block_final.next_pc = redirect_i.target;
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      block_q <= in_block_i;
      data_q  <= in_data_i;
      exc_q   <= in_exc_i;
      ppn_q   <= in_ppn_i;
      way_q   <= in_way_i;
    end else begin
      block_q <= block_final;
    end
  end

  // Fill flag
  logic build_q;
  logic in_evicted;
  logic held_evicted;

  assign in_evicted = evict_valid_i && (in_way_i == evict_way_i) &&
      (in_block_i.start_pc[LineOffsetBits+:IcSetBits] == evict_set_i);
  assign held_evicted = evict_valid_i && (way_q == evict_way_i) &&
      (block_q.start_pc[LineOffsetBits+:IcSetBits] == evict_set_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) build_q <= 1'b0;
    else if (take) build_q <= in_build_i && !build_cancel_i && !in_evicted;
    else if (build_cancel_i || held_evicted) build_q <= 1'b0;
  end

  assign out_build_o = build_q && !build_cancel_i && !held_evicted;
  assign out_ppn_o   = ppn_q;
  assign out_way_o   = way_q;

  assign out_valid_o = valid_q;
  assign out_block_o = block_final;
  assign out_data_o  = data_q;
  assign out_exc_o   = exc_q;

  a_handshake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({valid_q, in_ready_o}))
  else $error("sq_f2_reg: unknown handshake");

  a_hold_while_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && !out_ready_i && !held_killed |=>
      valid_q && $stable(
      {block_q.ftq_idx, block_q.start_pc, data_q}
  ))
  else $error("sq_f2_reg: block lost or replaced while stalled");

  a_keep_adopts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adopt_target |-> adopt)
  else $error("sq_f2_reg: a kept override of the block in F2 without its S2 result");

  a_adopt_as_broadcast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q && !held_killed |->
      (adopt == (s2_live_i && (!redirect_i.valid || redirect_i.ftq_idx == s2_idx_i) &&
                 (s2_idx_i == block_q.ftq_idx))) &&
      (adopt_target == (redirect_i.valid && redirect_i.keep &&
                        (redirect_i.ftq_idx == block_q.ftq_idx))))
  else $error("sq_f2_reg: a surviving block adopts other than the redirect broadcast says");

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !live_q |-> !in_ready_o)
  else $error("sq_f2_reg: ready before reset ended");

endmodule
