// Proof harness of the fetch target queue.
// The harness plays S0, fetch and a back end that commits up to two blocks per cycle in order and
// redirects only to blocks it has been given, and tags every block by its start PC. It keeps each
// entry's block (live, fetched, committed, retired, updated) and checks that allocation and fetch
// follow the pointer order, that no live block is overwritten before it has retired, that every
// committed block retires once, in commit order, and that commit updates come in commit order, at
// most once per block.
// S2 reports every block two cycles after its allocation unless a redirect squashed it.
// Pre-decode redirects and overrides are left out, and in the proof the metadata SRAM reads back
// anything.
module sq_formal_ftq
  import sq_pkg::*;
  import sq_formal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                             alloc_valid_i,
    input logic                             fetch_ready_i,
    input logic                             redirect_valid_i,
    input sq_redir_kind_e                   redirect_kind_i,
    input logic           [            1:0] redirect_idx_i,
    input logic           [            3:0] redirect_offset_i,
    input logic                             redirect_taken_i,
    input logic                             summary_valid_i,
    input logic           [            1:0] summary_idx_i,
    input sq_pd_summary_t                   summary_i,
    input logic           [CommitWidth-1:0] commit_valid_i,

    output logic alloc_ready_o,
    output logic fetch_valid_o
);

  localparam int unsigned Entries = FtqCfg.FtqEntries;
  localparam int unsigned Tags = 1 << FtqTagBits;

  typedef logic [1:0] entry_t;
  typedef logic [FtqTagBits-1:0] tag_t;

  // Unit at the proof size
  sq_vaddr_t alloc_pc;
  sq_ftq_idx_t alloc_idx;
  sq_redirect_t redirect;
  sq_fetch_block_t fetch_block;
  sq_pred_update_t update;
  sq_ftq_idx_t head;
  logic retire_valid;
  sq_ftq_ptr_t retire_ptr;
  tag_t next_tag_q;
  entry_t commit_q;
  logic s2_valid;
  entry_t s2_entry;
  logic [1:0] stage_valid_q;
  entry_t [1:0] stage_entry_q;

  sq_formal_ftq_dut u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_pc_i        (alloc_pc),
      .alloc_next_pc_i   ('0),
      .alloc_pred_i      ('0),
      .alloc_ready_o     (alloc_ready_o),
      .alloc_idx_o       (alloc_idx),
      .s2_valid_i        (s2_valid),
      .s2_idx_i          (sq_ftq_idx_t'(s2_entry)),
      .s2_pred_i         ('0),
      .s2_meta_i         ('0),
      .redirect_i        (redirect),
      .pd_summary_valid_i(summary_valid_i),
      .pd_summary_idx_i  (sq_ftq_idx_t'(summary_idx_i)),
      .pd_summary_i      (summary_i),
      .fetch_valid_o     (fetch_valid_o),
      .fetch_block_o     (fetch_block),
      .fetch_ready_i     (fetch_ready_i),
      .commit_valid_i    (commit_valid_i),
      .commit_idx_i      (sq_ftq_idx_t'(commit_q)),
      .update_o          (update),
      .retire_valid_o    (retire_valid),
      .retire_ptr_o      (retire_ptr),
      .head_o            (head)
  );

  // Blocks by entry
  logic [Entries-1:0] live_q;
  logic [Entries-1:0] fetched_q;
  logic [Entries-1:0] reported_q;
  logic [Entries-1:0] committed_q;
  logic [Entries-1:0] retired_q;
  logic [Entries-1:0] updated_q;
  tag_t [Entries-1:0] tag_q;
  tag_t [Entries-1:0] order_q;
  tag_t commit_order_q;
  entry_t alloc_q;
  entry_t fetch_q;
  entry_t retire_q;

  logic alloc_fire;
  logic fetch_fire;
  logic bypass_fetch;
  logic [Entries-1:0] younger;
  logic [Entries-1:0] update_hit;
  logic [Entries-1:0] update_passes;
  tag_t update_tag;
  entry_t fetch_entry;
  entry_t commit_next;
  entry_t retire_entry;
  logic [1:0] commit_count;
  logic retire_frees_alloc;

  assign alloc_fire = alloc_valid_i && alloc_ready_o && !redirect_valid_i;
  assign fetch_fire = fetch_valid_o && fetch_ready_i && !redirect_valid_i;
  assign fetch_entry = entry_t'(fetch_block.ftq_idx);
  assign bypass_fetch = alloc_fire && fetch_fire && fetch_q == alloc_q;
  assign update_tag = tag_t'(update.pc[FtqTagBits:1]);
  assign commit_next = commit_q + 1'b1;
  assign commit_count = 2'(commit_valid_i[0]) + 2'(commit_valid_i[1]);
  assign retire_entry = entry_t'(retire_ptr.idx);
  assign retire_frees_alloc = retire_valid && retire_entry == alloc_q;

  // S1 and S2 of the blocks allocated in the last two cycles
  assign s2_valid = stage_valid_q[1];
  assign s2_entry = stage_entry_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_entry_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[0] && !redirect_valid_i, alloc_fire};
      stage_entry_q <= {stage_entry_q[0], alloc_q};
    end
  end

  assign alloc_pc = sq_vaddr_t'({next_tag_q, 1'b0});

  always_comb begin
    redirect = '0;
    redirect.valid = redirect_valid_i;
    redirect.src = SqSrcBackend;
    redirect.kind = redirect_kind_i;
    redirect.ftq_idx = sq_ftq_idx_t'(redirect_idx_i);
    redirect.offset = sq_offset_t'(redirect_offset_i);
    redirect.taken = redirect_taken_i;
  end

  // Blocks younger than a redirected one sit between it and the allocation pointer. Updates are
  // ordered by commit number.
  always_comb begin
    update_hit = '0;
    update_passes = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      younger[entry] = live_q[entry] && entry_t'(entry_t'(entry) - redirect_idx_i - 1'b1) <
          entry_t'(alloc_q - redirect_idx_i - 1'b1);
      update_hit[entry] = live_q[entry] && tag_q[entry] == update_tag;
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      for (int unsigned other = 0; other < Entries; other++) begin
        if (update_hit[entry] && live_q[other] && updated_q[other] &&
            tag_t'(order_q[other] - order_q[entry]) != '0 &&
            tag_t'(order_q[other] - order_q[entry]) < tag_t'(Tags / 2)) begin
          update_passes[entry] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      fetched_q <= '0;
      reported_q <= '0;
      committed_q <= '0;
      retired_q <= '0;
      updated_q <= '0;
      tag_q <= '0;
      order_q <= '0;
      commit_order_q <= '0;
      alloc_q <= '0;
      fetch_q <= '0;
      commit_q <= '0;
      retire_q <= '0;
      next_tag_q <= '0;
    end else begin
      if (update.valid) updated_q <= updated_q | update_hit;
      if (s2_valid) reported_q[s2_entry] <= 1'b1;
      if (retire_valid) begin
        retired_q[retire_entry] <= 1'b1;
        retire_q <= retire_q + 1'b1;
      end
      if (commit_valid_i[0]) begin
        committed_q[commit_q] <= 1'b1;
        order_q[commit_q] <= commit_order_q;
      end
      if (commit_valid_i[1]) begin
        committed_q[commit_next] <= 1'b1;
        order_q[commit_next] <= commit_order_q + 1'b1;
      end
      commit_order_q <= commit_order_q + tag_t'(commit_count);
      commit_q <= commit_q + entry_t'(commit_count);
      if (redirect_valid_i) begin
        live_q  <= live_q & ~younger;
        alloc_q <= redirect_idx_i + 1'b1;
        fetch_q <= redirect_idx_i + 1'b1;
      end else begin
        if (fetch_fire) begin
          fetched_q[fetch_entry] <= 1'b1;
          fetch_q <= fetch_q + 1'b1;
        end
        if (alloc_fire) begin
          live_q[alloc_q] <= 1'b1;
          fetched_q[alloc_q] <= bypass_fetch;
          reported_q[alloc_q] <= 1'b0;
          committed_q[alloc_q] <= 1'b0;
          retired_q[alloc_q] <= 1'b0;
          updated_q[alloc_q] <= 1'b0;
          tag_q[alloc_q] <= next_tag_q;
          alloc_q <= alloc_q + 1'b1;
          next_tag_q <= next_tag_q + 1'b1;
        end
      end
    end
  end

  // Environment
`ifdef FORMAL
  logic formal_start_q = 1'b1;

  always_ff @(posedge clk_i) formal_start_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !formal_start_q);
  end
`endif

  // The back end commits the oldest block, and with it the next one, once each has been fetched
  // and reported by S2. It redirects only to such a block that it has not committed, and in the
  // cycle of a commit only to a block younger than the committed ones.
  m_commit_fetched :
  assume property (@(posedge clk_i) !rst_ni || !commit_valid_i[0] ||
      live_q[commit_q] && fetched_q[commit_q] && reported_q[commit_q] && !committed_q[commit_q] &&
      !(redirect_valid_i && redirect_idx_i == commit_q));

  m_commit_pair_fetched :
  assume property (@(posedge clk_i) !rst_ni || !commit_valid_i[1] ||
      commit_valid_i[0] && live_q[commit_next] && fetched_q[commit_next] &&
      reported_q[commit_next] && !committed_q[commit_next] &&
      !(redirect_valid_i && redirect_idx_i == commit_next));

  m_redirect_fetched :
  assume property (@(posedge clk_i) !rst_ni || !redirect_valid_i ||
      live_q[redirect_idx_i] && fetched_q[redirect_idx_i] && reported_q[redirect_idx_i] &&
      !committed_q[redirect_idx_i]);

  // Pre-decode writes summaries of fetched blocks that are not committed
  m_summary_fetched :
  assume property (@(posedge clk_i) !rst_ni || !summary_valid_i ||
      live_q[summary_idx_i] && fetched_q[summary_idx_i] && !committed_q[summary_idx_i] &&
      !redirect_valid_i);

  // Proof properties
  a_ftq_alloc_order :
  assert property (@(posedge clk_i) !rst_ni || !alloc_fire || alloc_idx == sq_ftq_idx_t'(alloc_q));

  a_ftq_no_overwrite :
  assert property (@(posedge clk_i) !rst_ni || !alloc_fire || !live_q[alloc_q] ||
      committed_q[alloc_q] && (retired_q[alloc_q] || retire_frees_alloc));

  a_ftq_retire_once_in_order :
  assert property (@(posedge clk_i) !rst_ni || !retire_valid ||
      retire_entry == retire_q && live_q[retire_q] && committed_q[retire_q] &&
      !retired_q[retire_q]);

  a_ftq_fetch_order :
  assert property (@(posedge clk_i) !rst_ni || !fetch_fire ||
      fetch_entry == fetch_q && fetch_block.ftq_idx == sq_ftq_idx_t'(fetch_q) &&
      (live_q[fetch_q] && !fetched_q[fetch_q] &&
       fetch_block.start_pc == sq_vaddr_t'({tag_q[fetch_q], 1'b0}) ||
       bypass_fetch && fetch_block.start_pc == alloc_pc));

  a_ftq_update_once_in_order :
  assert property (@(posedge clk_i) !rst_ni || !update.valid ||
      (update_hit & committed_q & ~updated_q & ~update_passes) != '0);

  a_ftq_head :
  assert property (@(posedge clk_i) !rst_ni || head == sq_ftq_idx_t'(commit_q));

  c_ftq_commit_pair_beside_redirect :
  cover property (@(posedge clk_i) rst_ni && commit_valid_i[1] && redirect_valid_i);

  c_ftq_retire_after_pair :
  cover property (@(posedge clk_i) rst_ni && retire_valid && committed_q == '1);

  c_ftq_update :
  cover property (@(posedge clk_i) rst_ni && update.valid && next_tag_q > tag_t'(6));

  c_ftq_redirect_refetch :
  cover property (@(posedge clk_i) rst_ni && fetch_fire && $past(
      redirect_valid_i
  ) && $past(
      alloc_fire, 2
  ));

  // Concurrent forms for simulation
`ifndef FORMAL
  s_ftq_alloc_after_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_valid_i ##1 alloc_fire |-> alloc_idx == sq_ftq_idx_t'(entry_t'($past(
      redirect_idx_i
  ) + 1'b1)));

  s_ftq_fetch_after_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_valid_i ##1 fetch_fire |-> fetch_block.ftq_idx ==
      sq_ftq_idx_t'(entry_t'($past(
      redirect_idx_i
  ) + 1'b1)));

  s_ftq_alloc_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_fire |-> alloc_idx == sq_ftq_idx_t'(alloc_q) &&
      (!live_q[alloc_q] || committed_q[alloc_q] && (retired_q[alloc_q] || retire_frees_alloc)));

  s_ftq_retire_once_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid |-> retire_entry == retire_q && live_q[retire_q] && committed_q[retire_q] &&
      !retired_q[retire_q]);

  s_ftq_fetch_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_fire && !bypass_fetch |-> fetch_block.ftq_idx == sq_ftq_idx_t'(fetch_q) &&
      live_q[fetch_q] && !fetched_q[fetch_q] &&
      fetch_block.start_pc == sq_vaddr_t'({tag_q[fetch_q], 1'b0}));

  s_ftq_update_once_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update.valid |-> (update_hit & committed_q & ~updated_q & ~update_passes) != '0);

  s_ftq_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i != '0 |=> head == sq_ftq_idx_t'(entry_t'($past(
      commit_q
  ) + $past(
      commit_count
  ))));
`endif

endmodule
