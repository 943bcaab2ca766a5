// Return-stack model driven by the block stream at the BPU. Every S0 block's checkpoint is kept
// per FTQ index, and a restore starts from that own copy, not from the checkpoint the design
// carries. After each restore the pointer, the depth and every valid entry are compared with the
// design's registers. Bound to sq_bpu, which sees the stack's ports and both FTQ indices.
module sq_tb_ras_check
  import sq_pkg::*;
  import sq_tb_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    // Take the restored block from the redirect broadcast instead of restore_idx_i
    parameter bit FromRedirect = 1'b1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input sq_ras_cp_t                    cur_o,
    input logic                          top_valid_o,
    input sq_vaddr_t                     top_o,
    input logic                          s0_fire_i,
    input sq_ras_act_t                   s0_act_i,
    input sq_ftq_idx_t                   s0_idx_i,
    input logic                          restore_i,
    input sq_ras_act_t                   restore_act_i,
    input sq_ftq_idx_t                   restore_idx_i,
    input sq_redirect_t                  redirect_i,
    input logic         [ VaddrBits-2:0] entries_i    [Cfg.RasEntries],
    input logic         [RasPtrBits-1:0] ptr_i,
    input logic         [  RasPtrBits:0] depth_i
);

  localparam int unsigned Entries = Cfg.RasEntries;
  localparam int unsigned Indices = 1 << FtqIdxBits;

  typedef logic [VaddrBits-2:0] addr_t;

  int unsigned ptr;
  int unsigned depth;
  addr_t stack[Entries];
  sq_ras_cp_t saved[Indices];
  bit saved_valid[Indices];
  bit compare_due;
  sq_redirect_t last_redirect;
  bit armed = 0;

  function automatic sq_ras_cp_t checkpoint();
    sq_ras_cp_t cp;
    cp.ptr   = RasPtrBits'(ptr);
    cp.depth = (RasPtrBits + 1)'(depth);
    cp.top   = stack[ptr];
    return cp;
  endfunction

  function automatic void apply(sq_ras_act_t act);
    if (act.op == SqRasPop || act.op == SqRasPopPush) begin
      ptr = (ptr + Entries - 1) % Entries;
      if (depth > 0) depth--;
    end
    if (act.op == SqRasPush || act.op == SqRasPopPush) begin
      ptr = (ptr + 1) % Entries;
      stack[ptr] = act.push;
      if (depth < Entries) depth++;
    end
  endfunction

  function automatic string describe(sq_ras_cp_t cp);
    return $sformatf("ptr %0d depth %0d top %h", cp.ptr, cp.depth, {cp.top, 1'b0});
  endfunction

  function automatic void compare_state();
    if (int'(ptr_i) != ptr || int'(depth_i) != depth) begin
      sq_tb_error($sformatf(
                  "return stack after a repair: ptr %0d depth %0d, expected %0d %0d",
                  ptr_i,
                  depth_i,
                  ptr,
                  depth
                  ));
    end
    for (int unsigned i = 0; i < depth; i++) begin
      int unsigned slot = (ptr + Entries - i) % Entries;
      if (entries_i[slot] !== stack[slot]) begin
        sq_tb_error($sformatf(
                    "return stack entry %0d (%0d below the top) %h, expected %h",
                    slot,
                    i,
                    {
                      entries_i[slot], 1'b0
                    },
                    {
                      stack[slot], 1'b0
                    }
                    ));
      end
    end
    sq_tb_pred_pkg::ras_repairs_checked++;
  endfunction

  // The model is stepped at the falling edge from the cycle's inputs, the design's registers
  // compared at the falling edge after a restore
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed = 1;
      ptr = 0;
      depth = 0;
      compare_due = 0;
      last_redirect = '0;
      foreach (saved_valid[i]) saved_valid[i] = 0;
    end else if (armed) begin
      sq_ras_cp_t expected;
      sq_ftq_idx_t idx;
      bit known;
      idx   = restore_idx_i;
      known = 1;
      if (compare_due) compare_state();
      compare_due = 0;

      // An override restores in its own cycle, a back-end or pre-decode redirect in the next
      if (FromRedirect) begin
        if (redirect_i.valid && redirect_i.src == SqSrcOverride) idx = redirect_i.ftq_idx;
        else if (last_redirect.valid && last_redirect.src != SqSrcOverride)
          idx = last_redirect.ftq_idx;
        else known = 0;
        if (restore_i && !known) sq_tb_error("return stack restored without a redirect");
        if (!restore_i && last_redirect.valid && last_redirect.src != SqSrcOverride)
          sq_tb_error("return stack not restored in the cycle after a redirect");
        last_redirect = redirect_i;
      end

      if (restore_i && known) begin
        if (!saved_valid[idx]) begin
          sq_tb_error($sformatf("return stack restored to block %0d, which S0 never took", idx));
        end else begin
          ptr = saved[idx].ptr;
          depth = saved[idx].depth;
          stack[ptr] = saved[idx].top;
        end
        apply(restore_act_i);
        compare_due = 1;
      end
      expected = checkpoint();
      if (cur_o.ptr != expected.ptr || cur_o.depth != expected.depth ||
          (depth != 0 && cur_o.top !== expected.top)) begin
        sq_tb_error($sformatf(
                    "return-stack checkpoint %s, expected %s%s",
                    describe(
                        cur_o
                    ),
                    describe(
                        expected
                    ),
                    restore_i ? " after a restore" : ""
                    ));
      end
      if (top_valid_o != (depth != 0) || (depth != 0 && top_o !== {stack[ptr], 1'b0})) begin
        sq_tb_error($sformatf(
                    "return-stack top %0d %h, expected %0d %h",
                    top_valid_o,
                    top_o,
                    depth != 0,
                    {
                      stack[ptr], 1'b0
                    }
                    ));
      end
      if (s0_fire_i) begin
        saved[s0_idx_i] = expected;
        saved_valid[s0_idx_i] = 1;
        apply(s0_act_i);
      end
    end
  end

endmodule
