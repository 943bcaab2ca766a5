// Checkpoint of every committed block that sends a predictor update, against the committed
// stream. Bound to sq_ftq and sampled at the falling edge, like the restore check.
module sq_tb_hist_commit_check
  import sq_pkg::*;
  import sq_tb_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            alloc_valid_i,
    input sq_vaddr_t       alloc_pc_i,
    input logic            alloc_ready_o,
    input sq_ftq_idx_t     alloc_idx_o,
    input logic            [CommitWidth-1:0] commit_valid_i,
    input sq_ftq_idx_t                       commit_idx_i,
    input sq_redirect_t    redirect_i,
    input sq_pred_update_t update_o
);

  localparam int unsigned Indices = 1 << FtqIdxBits;
  localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes);

  typedef struct {
    int idx;
    sq_vaddr_t start;
    bit emptied;
  } design_commit_t;

  // Start PCs as allocated, and the design's commits in order; the back-end model hands over the
  // same commits with their trace positions
  sq_vaddr_t start_pc[Indices];
  bit emptied[Indices];
  design_commit_t design_commits[$];
  bit armed = 0;

  function automatic string pending();
    string text = "";
    foreach (design_commits[i]) begin
      if (i < 4) begin
        text = {
          text, $sformatf(" [block %0d at %h]", design_commits[i].idx, design_commits[i].start)
        };
      end
    end
    return text;
  endfunction

  // A Replay or Trap at or before the start halfword leaves the block empty
  function automatic bit empties(sq_redirect_t redirect);
    logic signed [OffsetBits:0] start;
    if (!redirect.valid || redirect.src != SqSrcBackend) return 0;
    if (redirect.kind != SqRedirReplay && redirect.kind != SqRedirTrap) return 0;
    start = (OffsetBits + 1)'(start_pc[redirect.ftq_idx][PacketBits-1:1]);
    return redirect.offset <= start;
  endfunction

  // Blocks before the one that matches the update's PC sent no update. A block that the model
  // saw empty (the first half of an edge instruction, say) may still send one, and its history is
  // that before the next committed instruction. A block that a Replay or Trap emptied sends none
  // and is passed over, since a Replay refetches from the same PC.
  function automatic void check_update(sq_pred_update_t update);
    sq_tb_pred_pkg::sq_tb_commit_t block;
    sq_hist_cp_t expected;
    int match = -1;
    foreach (design_commits[i]) begin
      if (design_commits[i].start == update.pc && !design_commits[i].emptied) begin
        match = i;
        break;
      end
    end
    if (match < 0 || sq_tb_pred_pkg::commits.size() <= match) begin
      sq_tb_error($sformatf(
                  "predictor update for a block at %h that was not committed; pending:%s",
                  update.pc,
                  pending()
                  ));
      return;
    end
    for (int i = 0; i <= match; i++) begin
      design_commit_t seen = design_commits.pop_front();
      block = sq_tb_pred_pkg::commits.pop_front();
      if (block.idx != seen.idx) begin
        sq_tb_error($sformatf(
                    "commit order: the model committed block %0d, the design %0d", block.idx, seen.idx
                    ));
      end
      if (i < match && !block.empty) sq_tb_pred_pkg::blocks_without_update++;
    end
    if (block.position < 0) return;
    expected = sq_tb_pred_pkg::hist_expect(Cfg, block.position);
    if (update.meta.hist !== expected) begin
      sq_tb_error($sformatf(
                  "checkpoint of block %0d at %h (after %0d committed instructions) differs:%s",
                  block.idx,
                  update.pc,
                  block.position,
                  sq_tb_pred_pkg::hist_diff(
                      Cfg, update.meta.hist, expected
                  )
                  ));
    end
    sq_tb_pred_pkg::checkpoints_checked++;
  endfunction

  // Nothing is checked before the first reset. The commit is recorded before the rising edge that
  // samples it, and the update is checked after the model has recorded the same commit.
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed = 1;
      design_commits.delete();
      sq_tb_pred_pkg::commits.delete();
    end else if (armed) begin
      if (update_o.valid && sq_tb_pred_pkg::hist_present) check_update(update_o);
      if (alloc_valid_i && alloc_ready_o) begin
        start_pc[alloc_idx_o] = alloc_pc_i;
        emptied[alloc_idx_o]  = 0;
      end
      if (empties(redirect_i)) emptied[redirect_i.ftq_idx] = 1;
      for (int lane = 0; lane < CommitWidth; lane++) begin
        if (commit_valid_i[lane]) begin
          design_commit_t seen;
          sq_ftq_idx_t idx;
          idx = sq_ftq_idx_t'((int'(commit_idx_i) + lane) % Cfg.FtqEntries);
          seen.idx     = int'(idx);
          seen.start   = start_pc[idx];
          seen.emptied = emptied[idx];
          design_commits.push_back(seen);
        end
      end
    end
  end

endmodule
