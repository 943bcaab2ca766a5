// Fetch target queue.
// Every predicted block lives here from its allocation in S0 until its commit update has been read,
// in a circular buffer walked by four pointers: update, commit (head), IFU and BPU. Start PCs,
// predictions, pre-decode summaries and outcome flags are flop arrays because fetch, redirects, the
// PC port and the update read them in the same cycle, and prediction metadata sits in two
// single-port SRAM banks by index bit 0, with a one-entry buffer for an S2 write that finds its
// bank taken. When fetch has taken every allocated block, the S0 block bypasses the queue and
// goes to F0 in the cycle it is allocated. A back-end or pre-decode redirect reads the named
// block's checkpoint and hands it to the BPU in the next cycle with the block's corrected history
// bits and return-stack action.
module sq_ftq
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation from S0
    input  logic        alloc_valid_i,
    input  sq_vaddr_t   alloc_pc_i,
    input  sq_vaddr_t   alloc_next_pc_i,
    input  sq_pred_t    alloc_pred_i,
    output logic        alloc_ready_o,
    output sq_ftq_idx_t alloc_idx_o,
    output logic        alloc_phase_o,

    // Final prediction from S2
    input logic          s2_valid_i,
    input sq_ftq_idx_t   s2_idx_i,
    input sq_pred_t      s2_pred_i,
    input sq_pred_meta_t s2_meta_i,

    // Redirect broadcast
    input sq_redirect_t redirect_i,

    // Pre-decode summary from F2
    input logic           pd_summary_valid_i,
    input sq_ftq_idx_t    pd_summary_idx_i,
    input sq_pd_summary_t pd_summary_i,

    // Blocks to F0
    output logic            fetch_valid_o,
    output sq_fetch_block_t fetch_block_o,
    input  logic            fetch_ready_i,

    // Checkpoint restore of a redirected block, one cycle after the redirect
    output logic          restore_valid_o,
    output logic          restore_from_s2_o,
    output sq_hist_cp_t   restore_hist_o,
    output sq_ras_cp_t    restore_ras_o,
    output sq_hist_bits_t restore_bits_o,
    output sq_ras_act_t   restore_act_o,
    output sq_ftq_ptr_t   restore_ptr_o,
    output sq_loop_meta_t restore_loop_o,
    output sq_vaddr_t     restore_pc_o,
    output sq_hw_t        restore_end_o,
    output logic          restore_taken_o,
    output logic          restore_empty_o,

    // Commit of up to two blocks, and predictor update
    input  logic            [CommitWidth-1:0] commit_valid_i,
    input  sq_ftq_idx_t                       commit_idx_i,
    output sq_pred_update_t                   update_o,
    output logic                              retire_valid_o,
    output sq_ftq_ptr_t                       retire_ptr_o,

    // PC read lanes
    input  sq_ftq_idx_t [CommitWidth-1:0] pc_rd_idx_i,
    output sq_vaddr_t   [CommitWidth-1:0] pc_rd_start_o,
    output sq_vaddr_t   [CommitWidth-1:0] pc_rd_next_o,

    output sq_ftq_idx_t head_o
);

  localparam int unsigned Entries = Cfg.FtqEntries;
  localparam int unsigned EntryBits = $clog2(Entries);
  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam int unsigned HwIdxBits = $clog2(Halfwords);
  localparam int unsigned PcBits = VaddrBits - 1;
  localparam int unsigned MetaBits = $bits(sq_pred_meta_t);
  localparam int unsigned MetaBanks = 2;
  localparam int unsigned MetaBankBits = $clog2(MetaBanks);
  localparam int unsigned BankDepth = Entries / MetaBanks;
  localparam int unsigned BankAddrBits = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned DistBits = FtqIdxBits + 1;
  localparam int unsigned CommitCountBits = $clog2(CommitWidth + 1);

  // Stored forms with offsets cut to the packet size
  typedef logic [HwIdxBits-1:0] hw_idx_t;
  typedef logic [EntryBits-1:0] entry_t;

  typedef struct packed {
    logic    valid;
    hw_idx_t offset;
    sq_cfi_e kind;
  } slot_t;

  typedef struct packed {
    logic taken;
    hw_idx_t end_offset;
    slot_t [1:0] slots;
    logic behind_taken;
    hw_idx_t behind_offset;
  } pred_t;

  typedef struct packed {
    logic valid;
    hw_idx_t offset;
    sq_cfi_e kind;
    logic [TargetLoBits-1:0] target_lo;
    sq_carry_e carry;
  } cfi_t;

  typedef struct packed {
    cfi_t [1:0] cfi;
    logic third;
  } summary_t;

  // Queue pointer with a lap bit
  typedef struct packed {
    logic phase;
    sq_ftq_idx_t idx;
  } ptr_t;

  function automatic ptr_t ptr_next(input ptr_t ptr);
    ptr_t result;
    result.idx   = sq_ftq_next(ptr.idx, Entries);
    result.phase = (ptr.idx == FtqIdxBits'(Entries - 1)) ? ~ptr.phase : ptr.phase;
    return result;
  endfunction

  function automatic logic [DistBits-1:0] ptr_dist(input ptr_t ptr, input ptr_t base);
    logic [DistBits-1:0] diff;
    diff = {1'b0, ptr.idx} - {1'b0, base.idx};
    if (ptr.phase != base.phase) diff = diff + DistBits'(Entries);
    return diff;
  endfunction

  function automatic pred_t pred_store(input sq_pred_t pred);
    pred_t stored;
    stored.taken = pred.taken;
    stored.end_offset = hw_idx_t'(pred.end_offset);
    for (int i = 0; i < 2; i++) begin
      stored.slots[i].valid  = pred.slots[i].valid;
      stored.slots[i].offset = hw_idx_t'(pred.slots[i].offset);
      stored.slots[i].kind   = pred.slots[i].kind;
    end
    stored.behind_taken  = pred.behind_taken;
    stored.behind_offset = hw_idx_t'(pred.behind_offset);
    return stored;
  endfunction

  function automatic sq_pred_t pred_load(input pred_t stored);
    sq_pred_t pred;
    pred.taken = stored.taken;
    pred.end_offset = sq_hw_t'(stored.end_offset);
    for (int i = 0; i < 2; i++) begin
      pred.slots[i].valid  = stored.slots[i].valid;
      pred.slots[i].offset = sq_hw_t'(stored.slots[i].offset);
      pred.slots[i].kind   = stored.slots[i].kind;
    end
    pred.behind_taken  = stored.behind_taken;
    pred.behind_offset = sq_hw_t'(stored.behind_offset);
    return pred;
  endfunction

  function automatic summary_t summary_store(input sq_pd_summary_t summary);
    summary_t stored;
    stored.third = summary.third;
    for (int i = 0; i < 2; i++) begin
      stored.cfi[i].valid = summary.cfi[i].valid;
      stored.cfi[i].offset = hw_idx_t'(summary.cfi[i].offset);
      stored.cfi[i].kind = summary.cfi[i].kind;
      stored.cfi[i].target_lo = summary.cfi[i].target_lo;
      stored.cfi[i].carry = summary.cfi[i].carry;
    end
    return stored;
  endfunction

  function automatic sq_pd_summary_t summary_load(input summary_t stored);
    sq_pd_summary_t summary;
    summary.third = stored.third;
    for (int i = 0; i < 2; i++) begin
      summary.cfi[i].valid = stored.cfi[i].valid;
      summary.cfi[i].offset = sq_hw_t'(stored.cfi[i].offset);
      summary.cfi[i].kind = stored.cfi[i].kind;
      summary.cfi[i].target_lo = stored.cfi[i].target_lo;
      summary.cfi[i].carry = stored.cfi[i].carry;
    end
    return summary;
  endfunction

  // Entry arrays
  logic [PcBits-1:0] start_pc_q[Entries];
  pred_t pred_q[Entries];
  summary_t summary_q[Entries];
  logic [Entries-1:0] summary_valid_q;
  logic [Entries-1:0] mispredict_q;

  // Pointers
  ptr_t update_ptr_q;
  ptr_t head_q;
  ptr_t ifu_q;
  ptr_t bpu_q;
  ptr_t ifu_d;
  ptr_t bpu_d;
  ptr_t head_d;
  ptr_t update_ptr_d;

  // Next PC of an entry: the following entry's start, or the S0 PC for the youngest
  function automatic sq_vaddr_t next_pc_of(input sq_ftq_idx_t following, input sq_ftq_idx_t bpu_idx,
                                           input sq_vaddr_t s0_pc,
                                           input logic [PcBits-1:0] following_start);
    if (following == bpu_idx) return s0_pc;
    return {following_start, 1'b0};
  endfunction

  // Array rows of the pointers and ports
  sq_ftq_idx_t ifu_following;
  sq_ftq_idx_t update_following;
  sq_ftq_idx_t update_out_idx;
  ptr_t retire_ptr_q;
  entry_t bpu_entry;
  entry_t ifu_entry;
  entry_t ifu_following_entry;
  entry_t s2_entry;
  entry_t redirect_entry;
  entry_t summary_entry;
  entry_t update_ptr_entry;
  entry_t update_entry;
  entry_t update_following_entry;

  // A row past the last entry reads as zero, so that no read of the arrays is undefined. The
  // assertions below keep every index that the queue produces in range.
  function automatic logic fits(input entry_t entry);
    return 32'(entry) < Entries;
  endfunction

  assign ifu_following = sq_ftq_next(ifu_q.idx, Entries);
  assign update_following = sq_ftq_next(update_out_idx, Entries);
  assign bpu_entry = bpu_q.idx[EntryBits-1:0];
  assign ifu_entry = ifu_q.idx[EntryBits-1:0];
  assign ifu_following_entry = ifu_following[EntryBits-1:0];
  assign s2_entry = s2_idx_i[EntryBits-1:0];
  assign redirect_entry = redirect_i.ftq_idx[EntryBits-1:0];
  assign summary_entry = pd_summary_idx_i[EntryBits-1:0];
  assign update_ptr_entry = update_ptr_q.idx[EntryBits-1:0];
  assign update_entry = update_out_idx[EntryBits-1:0];
  assign update_following_entry = update_following[EntryBits-1:0];

  // Allocation and bypass. Both handshakes open one cycle after reset, from a reset flop.
  logic live_q;
  logic full;
  logic bypass;
  logic fetch_offer;
  logic alloc_fire;
  logic fetch_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign full = (update_ptr_q.idx == bpu_q.idx) && (update_ptr_q.phase != bpu_q.phase);
  assign alloc_ready_o = live_q && !full;
  assign alloc_idx_o = bpu_q.idx;
  assign alloc_phase_o = bpu_q.phase;
  assign alloc_fire = alloc_valid_i && alloc_ready_o && !redirect_i.valid;

  assign bypass = (ifu_q == bpu_q);
  assign fetch_offer = live_q && (bypass ? (alloc_valid_i && !full) : 1'b1);
  assign fetch_valid_o = fetch_offer;
  assign fetch_fire = fetch_offer && fetch_ready_i;

  // Fetch block
  always_comb begin
    if (bypass) begin
      fetch_block_o.ftq_idx = bpu_q.idx;
      fetch_block_o.start_pc = alloc_pc_i;
      fetch_block_o.next_pc = alloc_next_pc_i;
      fetch_block_o.pred = alloc_pred_i;
    end else begin
      fetch_block_o.ftq_idx = ifu_q.idx;
      fetch_block_o.start_pc = {(fits(ifu_entry) ? start_pc_q[ifu_entry] : '0), 1'b0};
      fetch_block_o.next_pc = next_pc_of(
        ifu_following,
        bpu_q.idx,
        alloc_pc_i,
        (fits(
          ifu_following_entry) ? start_pc_q[ifu_following_entry] : '0)
      );
      fetch_block_o.pred = pred_load(fits(ifu_entry) ? pred_q[ifu_entry] : '0);
    end
  end

  // Redirect target entry
  sq_ftq_idx_t redirect_idx;
  ptr_t redirect_ptr;
  ptr_t redirect_following;
  logic redirect_s2_same;

  assign redirect_idx = redirect_i.ftq_idx;
  assign redirect_ptr.idx = redirect_idx;
  assign redirect_ptr.phase = (redirect_idx >= head_q.idx) ? head_q.phase : ~head_q.phase;
  assign redirect_following = ptr_next(redirect_ptr);
  assign redirect_s2_same = s2_valid_i && (s2_idx_i == redirect_idx);

  // Corrected end of the redirected block. Offsets are compared as offset + 1 so that the edge
  // offset -1 becomes 0 and everything stays unsigned.
  logic [PcBits-1:0] redirect_start;
  cfi_t [1:0] redirect_cfi;
  logic redirect_summary_valid;
  logic [1:0] cfi_valid;
  logic [1:0][OffsetBits-1:0] cfi_plus;
  pred_t redirect_base;
  pred_t redirect_pred;
  logic [OffsetBits-1:0] offset_plus;
  logic [OffsetBits-1:0] start_plus;
  logic [OffsetBits-1:0] target_plus;
  logic target_in_packet;
  logic redirect_empty;
  logic redirect_flag;
  sq_vaddr_t redirect_old_next;
  logic redirect_changes;

  assign redirect_start = fits(redirect_entry) ? start_pc_q[redirect_entry] : '0;
  assign redirect_cfi = fits(redirect_entry) ? summary_q[redirect_entry].cfi : '0;
  assign redirect_summary_valid = fits(redirect_entry) && summary_valid_q[redirect_entry];
  for (genvar i = 0; i < 2; i++) begin : g_cfi
    assign cfi_valid[i] = redirect_cfi[i].valid;
    assign cfi_plus[i]  = OffsetBits'(redirect_cfi[i].offset) + 1'b1;
  end
  assign redirect_base = redirect_s2_same ? pred_store(
      s2_pred_i
  ) : (fits(
      redirect_entry
  ) ? pred_q[redirect_entry] : '0);
  assign offset_plus = OffsetBits'(redirect_i.offset) + 1'b1;
  assign start_plus = OffsetBits'(redirect_start[HwIdxBits-1:0]) + 1'b1;
  assign target_plus = OffsetBits'(redirect_i.target[HwIdxBits:1]) + 1'b1;
  assign target_in_packet = redirect_i.target[VaddrBits-1:HwIdxBits+1] ==
      redirect_start[PcBits-1:HwIdxBits];

  // A pre-decode redirect also repairs history and return stack alone, with the block's end,
  // outcome and target as predicted. Only one that changes them marks the block mispredicted,
  // because the indirect predictor reads the flag as a wrong target.
  assign redirect_old_next = next_pc_of(
      redirect_following.idx,
      bpu_q.idx,
      alloc_pc_i,
      (fits(
          redirect_following.idx[EntryBits-1:0]) ? start_pc_q[redirect_following.idx[EntryBits-1:0]] : '0)
  );
  assign redirect_changes = (redirect_i.taken != redirect_base.taken) ||
      (hw_idx_t'(redirect_i.offset) != redirect_base.end_offset) ||
      (redirect_i.taken && redirect_i.target != redirect_old_next);

  always_comb begin
    redirect_pred  = redirect_base;
    redirect_empty = 1'b0;
    redirect_flag  = 1'b0;
    unique case (redirect_i.src)
      SqSrcBackend: begin
        unique case (redirect_i.kind)
          SqRedirMispredict, SqRedirRestart: begin
            redirect_flag = (redirect_i.kind == SqRedirMispredict);
            if (redirect_i.kind == SqRedirMispredict && redirect_i.taken) begin
              // First pre-decoded slot at or after the named micro-op
              redirect_pred.taken = 1'b1;
              if (cfi_valid[0] && cfi_plus[0] >= offset_plus) begin
                redirect_pred.end_offset = hw_idx_t'(cfi_plus[0] - 1'b1);
              end else if (cfi_valid[1] && cfi_plus[1] >= offset_plus) begin
                redirect_pred.end_offset = hw_idx_t'(cfi_plus[1] - 1'b1);
              end else if (offset_plus == '0) begin
                redirect_pred.end_offset = '0;
              end else begin
                redirect_pred.end_offset = hw_idx_t'(redirect_i.offset);
              end
            end else begin
              // Not taken, or restart: end just before a target inside the packet
              redirect_pred.taken = 1'b0;
              if (target_in_packet && target_plus > offset_plus && target_plus > 1) begin
                redirect_pred.end_offset = hw_idx_t'(target_plus - OffsetBits'(2));
              end else begin
                redirect_pred.end_offset = hw_idx_t'(Halfwords - 1);
              end
            end
          end
          default: begin
            // Replay and trap truncate before the named micro-op
            redirect_pred.taken = 1'b0;
            redirect_empty = offset_plus <= start_plus;
            redirect_pred.end_offset = hw_idx_t'(redirect_i.offset - 1'b1);
          end
        endcase
      end
      SqSrcPredecode, SqSrcOverride: begin
        redirect_flag = (redirect_i.src == SqSrcPredecode) && redirect_changes;
        redirect_pred.taken = redirect_i.taken;
        redirect_pred.end_offset = hw_idx_t'(redirect_i.offset);
      end
      default: ;
    endcase
  end

  // Corrected history bits and return-stack action of the redirected block: its pre-decoded
  // conditional branches up to the corrected end, and the kind of a taken end
  logic [OffsetBits-1:0] end_plus;
  logic [1:0] cfi_in;
  logic [1:0] cfi_at_end;
  sq_hist_bits_t redirect_bits;
  sq_cfi_e redirect_end_kind;
  sq_ras_act_t redirect_act;
  logic [PcBits-HwIdxBits-1:0] redirect_packet;

  assign end_plus = OffsetBits'(redirect_pred.end_offset) + 1'b1;
  assign redirect_packet = redirect_start[PcBits-1:HwIdxBits];

  always_comb begin
    redirect_bits = '0;
    redirect_end_kind = SqCfiNone;
    for (int i = 0; i < 2; i++) begin
      cfi_in[i] = redirect_summary_valid && !redirect_empty && cfi_valid[i] &&
          cfi_plus[i] <= end_plus;
      cfi_at_end[i] = cfi_in[i] && cfi_plus[i] == end_plus;
      if (cfi_in[i] && redirect_cfi[i].kind == SqCfiBranch) begin
        redirect_bits.bits[redirect_bits.count[0]] = redirect_pred.taken && cfi_at_end[i];
        redirect_bits.count = redirect_bits.count + 1'b1;
      end
      if (cfi_at_end[i] && redirect_pred.taken) redirect_end_kind = redirect_cfi[i].kind;
    end
    redirect_act.op = sq_ras_op(redirect_end_kind);
    if (redirect_pred.end_offset == hw_idx_t'(Halfwords - 1)) begin
      redirect_act.push = {redirect_packet + 1'b1, HwIdxBits'(0)};
    end else begin
      redirect_act.push = {redirect_packet, redirect_pred.end_offset + 1'b1};
    end
  end

  // Entry arrays, datapath only
  always_ff @(posedge clk_i) begin
    if (alloc_fire) start_pc_q[bpu_entry] <= alloc_pc_i[VaddrBits-1:1];
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_i) pred_q[s2_entry] <= pred_store(s2_pred_i);
    if (alloc_fire) pred_q[bpu_entry] <= pred_store(alloc_pred_i);
    if (redirect_i.valid) pred_q[redirect_entry] <= redirect_pred;
  end

  always_ff @(posedge clk_i) begin
    if (pd_summary_valid_i) summary_q[summary_entry] <= summary_store(pd_summary_i);
  end

  // Entry flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_valid_q <= '0;
      mispredict_q <= '0;
    end else begin
      if (pd_summary_valid_i) summary_valid_q[summary_entry] <= 1'b1;
      if (redirect_i.valid && redirect_empty) summary_valid_q[redirect_entry] <= 1'b0;
      if (redirect_i.valid && redirect_flag) mispredict_q[redirect_entry] <= 1'b1;
      if (alloc_fire) begin
        summary_valid_q[bpu_entry] <= 1'b0;
        mispredict_q[bpu_entry] <= 1'b0;
      end
    end
  end

  // Metadata banks. Index bit 0 picks the bank and the other bits the row. A redirect read wins
  // its bank, then the update read, then the writes. An S2 write that finds its bank taken by the
  // update is parked in a one-entry buffer and written in the next cycle, when the update has moved
  // on to the other bank and S2 writes there too. A redirect naming the block in S2 takes its
  // checkpoint from S2, and one naming the parked block from the buffer, so neither takes a bank.
  // No redirect can name a block younger than the parked one that S2 has passed, so nothing else
  // holds the parked write back, and no block is committed in the cycle after its S2, so the update
  // never wants the parked block.
  //
  // The update read goes before S2 because, in a full FTQ, S2 writes the entry that the update
  // freed three cycles before. When the S2 write won, the two met in one bank whenever the update
  // had read twice in those three cycles, so a full FTQ could settle at one update every other
  // cycle. Four banks by bits 1:0 avoided the meeting, with 32 macros of 12 used rows.
  //
  // Each bank holds Entries / 2 rows of $bits(sq_pred_meta_t), which the RAM wrapper tiles onto
  // fakeram_32x46 macros, one per 46 bits of width and both builds alike. Up to 368 bits this is
  // 8 per bank and 16 per build (328 bits now), 369 to 414 bits take 9 per bank and 18 per build,
  // and 415 to 460 take 10 and 20.
  if (Entries % MetaBanks != 0) begin : g_bank_check_entries
    $error("sq_ftq: the metadata banks need an even number of entries");
  end

  logic [BankAddrBits-1:0] redirect_row;
  logic [BankAddrBits-1:0] s2_row;
  logic [BankAddrBits-1:0] update_row;
  logic [BankAddrBits-1:0] parked_row;

  // Parked S2 write
  logic parked_valid_q;
  sq_ftq_idx_t parked_idx_q;
  sq_pred_meta_t parked_meta_q;
  logic [FtqIdxBits-1:0] named_age;
  logic [FtqIdxBits-1:0] parked_age;
  logic parked_live;
  logic redirect_parked_same;
  logic redirect_reads;
  logic s2_keep;
  logic s2_direct;
  logic s2_park;
  logic parked_drain;

  assign redirect_row = BankAddrBits'(redirect_idx[FtqIdxBits-1:MetaBankBits]);
  assign s2_row = BankAddrBits'(s2_idx_i[FtqIdxBits-1:MetaBankBits]);
  assign update_row = BankAddrBits'(update_ptr_q.idx[FtqIdxBits-1:MetaBankBits]);
  assign parked_row = BankAddrBits'(parked_idx_q[FtqIdxBits-1:MetaBankBits]);

  logic update_pending;
  logic update_ptr_summary_valid;
  logic update_wanted;
  logic update_skip;
  logic update_read;
  logic [MetaBankBits-1:0] redirect_bank;
  logic [MetaBankBits-1:0] s2_bank;
  logic [MetaBankBits-1:0] update_bank;
  logic [MetaBankBits-1:0] parked_bank;
  logic [MetaBanks-1:0] bank_redirect;
  logic [MetaBanks-1:0] bank_drain;
  logic [MetaBanks-1:0] bank_s2;
  logic [MetaBanks-1:0] bank_update;
  logic [MetaBanks-1:0][MetaBits-1:0] bank_rdata;
  logic update_out_valid_q;
  logic retire_valid_q;

  assign redirect_bank = redirect_idx[MetaBankBits-1:0];
  assign s2_bank = s2_idx_i[MetaBankBits-1:0];
  assign update_bank = update_ptr_q.idx[MetaBankBits-1:0];
  assign parked_bank = parked_idx_q[MetaBankBits-1:0];

  assign named_age = sq_ftq_age(redirect_idx, head_q.idx, Entries);
  assign parked_age = sq_ftq_age(parked_idx_q, head_q.idx, Entries);
  assign parked_live = parked_valid_q && !(redirect_i.valid && parked_age > named_age);
  assign redirect_parked_same = parked_valid_q && (parked_idx_q == redirect_idx);
  assign redirect_reads = redirect_i.valid && !redirect_s2_same && !redirect_parked_same;
  assign s2_keep = s2_valid_i && (!redirect_i.valid || redirect_s2_same);

  assign update_pending = (update_ptr_q != head_q);
  assign update_ptr_summary_valid = fits(update_ptr_entry) && summary_valid_q[update_ptr_entry];
  assign update_wanted = update_pending && update_ptr_summary_valid;
  assign update_skip = update_pending && !update_ptr_summary_valid;

  // Bank arbitration. The users other than the redirect ask from registered state and S2 alone,
  // and the redirect only takes the bank it reads, so that the redirect port reaches the macro
  // pins through few gates. A write of a block that a redirect squashes in this cycle may still go
  // ahead. That is harmless, because S2 writes the entry again before anything reads it.
  logic [MetaBanks-1:0] want_update;
  logic [MetaBanks-1:0] want_drain;
  logic [MetaBanks-1:0] want_s2;

  for (genvar bank = 0; bank < MetaBanks; bank++) begin : g_bank
    logic req;
    logic [BankAddrBits-1:0] addr;
    sq_pred_meta_t wdata;

    assign want_update[bank] = update_wanted && (update_bank == MetaBankBits'(bank));
    assign want_drain[bank] = parked_valid_q && (parked_bank == MetaBankBits'(bank));
    assign want_s2[bank] = s2_valid_i && (s2_bank == MetaBankBits'(bank));
    assign bank_redirect[bank] = redirect_reads && (redirect_bank == MetaBankBits'(bank));
    assign bank_update[bank] = want_update[bank] && !bank_redirect[bank];
    assign bank_drain[bank] = want_drain[bank] && !want_update[bank] && !bank_redirect[bank];
    assign bank_s2[bank] = want_s2[bank] && !want_update[bank] && !want_drain[bank] &&
        !bank_redirect[bank];
    assign req = bank_redirect[bank] || want_update[bank] || want_drain[bank] || want_s2[bank];

    always_comb begin
      if (bank_redirect[bank]) addr = redirect_row;
      else if (want_update[bank]) addr = update_row;
      else if (want_drain[bank]) addr = parked_row;
      else addr = s2_row;
    end

    assign wdata = want_drain[bank] ? parked_meta_q : s2_meta_i;

    sq_sram_sp #(
        .Depth(BankDepth),
        .Width(MetaBits)
    ) u_meta (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (bank_drain[bank] || bank_s2[bank]),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(bank_rdata[bank])
    );
  end

  assign s2_direct = |bank_s2;
  assign s2_park = s2_keep && !s2_direct;
  assign parked_drain = |bank_drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_valid_q <= 1'b0;
      parked_idx_q   <= '0;
    end else begin
      parked_valid_q <= s2_park || (parked_live && !parked_drain);
      if (s2_park) parked_idx_q <= s2_idx_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_park) parked_meta_q <= s2_meta_i;
  end

  assign update_read = |bank_update;

  // Restore of a back-end or pre-decode redirect: the bank read of this cycle, the parked write,
  // or S2's checkpoint when the redirect names the block that S2 writes now. The parked meta
  // still holds the named block in the next cycle, because S2's block is squashed with it.
  logic restore_valid_q;
  logic restore_from_s2_q;
  logic restore_from_parked_q;
  sq_hist_bits_t restore_bits_q;
  sq_ras_act_t restore_act_q;
  ptr_t restore_ptr_q;
  logic restore_empty_q;
  pred_t restore_pred;
  sq_pred_meta_t restore_meta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) restore_valid_q <= 1'b0;
    else restore_valid_q <= redirect_i.valid && (redirect_i.src != SqSrcOverride);
  end

  always_ff @(posedge clk_i) begin
    if (redirect_i.valid) begin
      restore_from_s2_q <= redirect_s2_same;
      restore_from_parked_q <= redirect_parked_same;
      restore_bits_q <= redirect_bits;
      restore_act_q <= redirect_act;
      restore_ptr_q <= redirect_ptr;
      restore_empty_q <= redirect_empty;
    end
  end

  assign restore_meta = restore_from_parked_q ? parked_meta_q :
      bank_rdata[restore_ptr_q.idx[MetaBankBits-1:0]];
  assign restore_valid_o = restore_valid_q;
  assign restore_from_s2_o = restore_from_s2_q;
  assign restore_hist_o = restore_meta.hist;
  assign restore_ras_o = restore_meta.ras;
  assign restore_bits_o = restore_bits_q;
  assign restore_act_o = restore_act_q;
  assign restore_ptr_o = restore_ptr_q;
  assign restore_loop_o = restore_meta.loop;
  assign restore_pc_o = {
    (fits(restore_ptr_q.idx[EntryBits-1:0]) ? start_pc_q[restore_ptr_q.idx[EntryBits-1:0]] : '0),
    1'b0
  };
  // The redirect wrote the corrected end into the prediction array
  assign restore_pred = fits(restore_ptr_q.idx[EntryBits-1:0]) ?
      pred_q[restore_ptr_q.idx[EntryBits-1:0]] : '0;
  assign restore_end_o = sq_hw_t'(restore_pred.end_offset);
  assign restore_taken_o = restore_pred.taken;
  assign restore_empty_o = restore_empty_q;

  // The rest of the metadata goes to the commit update only
  logic unused_restore_meta;
  assign unused_restore_meta = ^{restore_meta.btb, restore_meta.bim, restore_meta.ubtb,
                                 restore_meta.tage, restore_meta.ind, restore_meta.sc,
                                 restore_pred.slots, restore_pred.behind_taken,
                                 restore_pred.behind_offset};

  // Pointer updates
  ptr_t ifu_after;
  ptr_t bpu_after;

  assign ifu_after = fetch_fire ? ptr_next(ifu_q) : ifu_q;
  assign bpu_after = alloc_fire ? ptr_next(bpu_q) : bpu_q;

  always_comb begin
    ifu_d = ifu_after;
    bpu_d = bpu_after;
    if (redirect_i.valid) begin
      bpu_d = redirect_following;
      if (redirect_i.src == SqSrcOverride && !redirect_i.keep) begin
        // Refetch the overridden block if fetch has taken it, this cycle included
        if (ptr_dist(ifu_after, head_q) > ptr_dist(redirect_ptr, head_q)) ifu_d = redirect_ptr;
      end else begin
        ifu_d = redirect_following;
      end
    end
  end

  // Commits of this cycle. Lane 1 only ever comes with lane 0, so the count is the head's step.
  logic [CommitCountBits-1:0] commit_count;

  always_comb begin
    commit_count = '0;
    for (int lane = 0; lane < CommitWidth; lane++) begin
      commit_count = commit_count + CommitCountBits'(commit_valid_i[lane]);
    end
  end

  always_comb begin
    head_d = head_q;
    for (int lane = 0; lane < CommitWidth; lane++) begin
      if (CommitCountBits'(lane) < commit_count) head_d = ptr_next(head_d);
    end
  end

  assign update_ptr_d = (update_read || update_skip) ? ptr_next(update_ptr_q) : update_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_ptr_q <= '0;
      head_q <= '0;
      ifu_q <= '0;
      bpu_q <= '0;
      update_out_valid_q <= 1'b0;
      retire_valid_q <= 1'b0;
      retire_ptr_q <= '0;
    end else begin
      update_ptr_q <= update_ptr_d;
      head_q <= head_d;
      ifu_q <= ifu_d;
      bpu_q <= bpu_d;
      update_out_valid_q <= update_read;
      retire_valid_q <= update_read || update_skip;
      if (update_read || update_skip) retire_ptr_q <= update_ptr_q;
    end
  end

  assign head_o = head_q.idx;

  // Every block the update pointer passes retires in the cycle its update goes out, or would. The
  // retired pointer also addresses that update.
  assign retire_valid_o = retire_valid_q;
  assign retire_ptr_o = retire_ptr_q;
  assign update_out_idx = retire_ptr_q.idx;

  // Commit update, one cycle after the metadata read
  pred_t update_pred;
  summary_t update_summary;

  assign update_pred = fits(update_entry) ? pred_q[update_entry] : '0;
  assign update_summary = fits(update_entry) ? summary_q[update_entry] : '0;

  always_comb begin
    update_o.valid = update_out_valid_q;
    update_o.pc = {(fits(update_entry) ? start_pc_q[update_entry] : '0), 1'b0};
    update_o.pd = summary_load(update_summary);
    update_o.taken = update_pred.taken;
    update_o.end_offset = sq_hw_t'(update_pred.end_offset);
    update_o.target = next_pc_of(
      update_following,
      bpu_q.idx,
      alloc_pc_i,
      (fits(
        update_following_entry) ? start_pc_q[update_following_entry] : '0)
    );
    for (int i = 0; i < 2; i++) begin
      update_o.br_taken[i] = update_pred.taken && update_summary.cfi[i].valid &&
          (update_pred.end_offset == update_summary.cfi[i].offset);
    end
    update_o.mispredict = fits(update_entry) && mispredict_q[update_entry];
    update_o.pred_slots = pred_load(update_pred).slots;
    update_o.meta = bank_rdata[update_out_idx[MetaBankBits-1:0]];
  end

  // PC read lanes. Only the index is registered: the arrays and the S0 PC are flops, and both
  // outputs then show the entry as it stands after the sampling edge. An entry freed at that edge
  // still holds its block, because the allocation that reuses it writes one edge later.
  sq_ftq_idx_t [CommitWidth-1:0] pc_rd_idx_q;

  for (genvar lane = 0; lane < CommitWidth; lane++) begin : g_pc_rd
    sq_ftq_idx_t following;
    entry_t entry;
    entry_t following_entry;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) pc_rd_idx_q[lane] <= '0;
      else pc_rd_idx_q[lane] <= pc_rd_idx_i[lane];
    end

    assign following = sq_ftq_next(pc_rd_idx_q[lane], Entries);
    assign entry = pc_rd_idx_q[lane][EntryBits-1:0];
    assign following_entry = following[EntryBits-1:0];

    assign pc_rd_start_o[lane] = {(fits(entry) ? start_pc_q[entry] : '0), 1'b0};
    assign pc_rd_next_o[lane] = next_pc_of(
        following, bpu_q.idx, alloc_pc_i, (fits(following_entry) ? start_pc_q[following_entry] : '0)
    );
  end

  // Assertions
  logic [  DistBits-1:0] head_dist_update;
  logic [  DistBits-1:0] ifu_dist_head;
  logic [  DistBits-1:0] bpu_dist_head;
  logic [  DistBits-1:0] bpu_dist_update;
  logic [FtqIdxBits-1:0] redirect_age;
  logic [FtqIdxBits-1:0] s2_age;
  logic [FtqIdxBits-1:0] pd_age;

  assign head_dist_update = ptr_dist(head_q, update_ptr_q);
  assign ifu_dist_head = ptr_dist(ifu_q, head_q);
  assign bpu_dist_head = ptr_dist(bpu_q, head_q);
  assign bpu_dist_update = ptr_dist(bpu_q, update_ptr_q);
  assign redirect_age = sq_ftq_age(redirect_idx, head_q.idx, Entries);
  assign s2_age = sq_ftq_age(s2_idx_i, head_q.idx, Entries);
  assign pd_age = sq_ftq_age(pd_summary_idx_i, head_q.idx, Entries);

  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |->
      !alloc_ready_o && !fetch_valid_o && !update_o.valid && !restore_valid_o)
  else $error("FTQ offers a transfer in reset");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {alloc_ready_o, fetch_valid_o, update_o.valid, head_o, restore_valid_o}
  ))
  else $error("FTQ valid or ready unknown");

  a_restore_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_valid_o && !restore_from_s2_o |->
      !$isunknown(
      {restore_hist_o, restore_ras_o.ptr, restore_ras_o.depth, restore_bits_o}
  ))
  else $error("FTQ restores an unknown checkpoint");

  a_restore_bits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_valid_o |-> restore_bits_o.count <= 2'd2)
  else $error("FTQ restore with more than two history bits");

  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        alloc_valid_i,
        s2_valid_i,
        redirect_i.valid,
        pd_summary_valid_i,
        fetch_ready_i,
        commit_valid_i
      }
  ))
  else $error("FTQ input valid unknown");

  a_pointer_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_ptr_q.idx < FtqIdxBits'(Entries) && head_q.idx < FtqIdxBits'(Entries) &&
      ifu_q.idx < FtqIdxBits'(Entries) && bpu_q.idx < FtqIdxBits'(Entries) &&
      update_out_idx < FtqIdxBits'(Entries))
  else $error("FTQ pointer out of range");

  for (genvar lane = 0; lane < CommitWidth; lane++) begin : g_pc_rd_check
    a_pc_rd_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pc_rd_idx_q[lane] < FtqIdxBits'(Entries))
    else $error("FTQ PC read lane %0d index out of range", lane);
  end

  a_port_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!redirect_i.valid || redirect_i.ftq_idx < FtqIdxBits'(Entries)) &&
      (!s2_valid_i || s2_idx_i < FtqIdxBits'(Entries)) &&
      (!pd_summary_valid_i || pd_summary_idx_i < FtqIdxBits'(Entries)))
  else $error("FTQ port index out of range");

  a_pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_dist_update + ifu_dist_head <= bpu_dist_update && ifu_dist_head <= bpu_dist_head &&
      bpu_dist_update <= DistBits'(Entries))
  else $error("FTQ pointers out of order");

  a_commit_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i != '0 |-> commit_idx_i == head_q.idx)
  else $error("FTQ commit of %0d is not the head %0d", commit_idx_i, head_q.idx);

  for (genvar lane = 1; lane < CommitWidth; lane++) begin : g_commit_lane_check
    a_commit_lanes_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_valid_i[lane] |-> commit_valid_i[lane-1])
    else $error("FTQ commit on lane %0d without lane %0d", lane, lane - 1);
  end

  a_commit_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) DistBits'(commit_count) <= bpu_dist_head)
  else $error("FTQ commits %0d blocks with %0d allocated", commit_count, bpu_dist_head);

  a_commit_fetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) DistBits'(commit_count) <= ifu_dist_head)
  else $error("FTQ commits %0d blocks with %0d fetched", commit_count, ifu_dist_head);

  a_commit_redirect_younger :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_i.valid && commit_count != '0 |-> FtqIdxBits'(commit_count) <= redirect_age)
  else $error("FTQ redirect names entry %0d, which is committed in the same cycle", redirect_idx);

  a_redirect_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_i.valid |-> DistBits'(redirect_age) < bpu_dist_head && redirect_i.src != SqSrcNone)
  else $error("FTQ redirect names entry %0d outside the queue", redirect_idx);

  a_redirect_fetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_i.valid && redirect_i.src != SqSrcOverride |->
      DistBits'(redirect_age) < ifu_dist_head)
  else $error("FTQ back-end or pre-decode redirect names unfetched entry %0d", redirect_idx);

  a_s2_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_i && !redirect_i.valid |-> DistBits'(s2_age) < bpu_dist_head)
  else $error("FTQ S2 write to entry %0d outside the queue", s2_idx_i);

  a_s2_drop_squashed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_i && !s2_direct && !s2_park |-> redirect_i.valid && s2_age > redirect_age)
  else $error("FTQ dropped the S2 metadata of a live entry");

  a_summary_fetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pd_summary_valid_i && !redirect_i.valid |-> DistBits'(pd_age) < ifu_dist_head)
  else $error("FTQ summary for unfetched entry %0d", pd_summary_idx_i);

  a_alloc_offset_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i |-> {1'b0, alloc_pred_i.end_offset} < (HwBits + 1)'(Halfwords))
  else $error("FTQ allocation end beyond the fetch packet");

  a_s2_offset_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_i |-> {1'b0, s2_pred_i.end_offset} < (HwBits + 1)'(Halfwords))
  else $error("FTQ S2 end beyond the fetch packet");

  a_redirect_offset_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_i.valid && redirect_i.src != SqSrcBackend |->
      {1'b0, redirect_i.offset} < (OffsetBits + 1)'(Halfwords))
  else $error("FTQ redirect end beyond the fetch packet");

  a_summary_offsets_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pd_summary_valid_i |-> {1'b0, pd_summary_i.cfi[0].offset} < (HwBits + 1)'(Halfwords) &&
      {1'b0, pd_summary_i.cfi[1].offset} < (HwBits + 1)'(Halfwords))
  else $error("FTQ summary offset beyond the fetch packet");

  for (genvar bank = 0; bank < MetaBanks; bank++) begin : g_bank_check
    a_bank_one_user :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {bank_redirect[bank], bank_update[bank], bank_drain[bank], bank_s2[bank]}
    ))
    else $error("FTQ metadata bank %0d has two users", bank);
  end

  a_parked_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) parked_live |-> parked_drain)
  else $error("FTQ holds the parked write of entry %0d a second cycle", parked_idx_q);

  a_update_not_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_read |-> !(parked_valid_q && parked_idx_q == update_ptr_q.idx))
  else $error("FTQ update reads entry %0d before its parked write", update_ptr_q.idx);

  a_parked_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      parked_valid_q |-> DistBits'(parked_age) < bpu_dist_head)
  else $error("FTQ parked write of entry %0d outside the queue", parked_idx_q);

  a_parked_restore_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_i.valid |-> !(redirect_s2_same && redirect_parked_same))
  else $error("FTQ redirect finds its block both in S2 and parked");

  a_update_meta_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_o.valid |-> !$isunknown(
      {update_o.meta, update_o.pc, update_o.target}
  ))
  else $error("FTQ update carries unknown data");

  a_update_retires :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_o.valid |-> retire_valid_o)
  else $error("FTQ sends an update without retiring its block");

  a_bypass_content :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_valid_o && bypass |-> fetch_block_o.ftq_idx == alloc_idx_o)
  else $error("FTQ bypass index mismatch");

`ifndef SYNTHESIS
  // Shadow scoreboard: every allocation ends in exactly one commit or one squash
  typedef enum logic [1:0] {
    ShadowFree,
    ShadowLive,
    ShadowCommitted
  } shadow_e;

  shadow_e shadow_q[Entries];
  logic [Entries-1:0] shadow_live;
  logic [Entries-1:0] window_live;
  logic [Entries-1:0] squash_mask;
  int unsigned allocated_count_q;
  int unsigned committed_count_q;
  int unsigned squashed_count_q;
  int unsigned live_count;
  entry_t [CommitWidth-1:0] commit_entry;

  always_comb begin
    sq_ftq_idx_t idx;
    idx = head_q.idx;
    for (int lane = 0; lane < CommitWidth; lane++) begin
      commit_entry[lane] = idx[EntryBits-1:0];
      idx = sq_ftq_next(idx, Entries);
    end
  end

  always_comb begin
    live_count = 0;
    for (int e = 0; e < Entries; e++) begin
      logic [FtqIdxBits-1:0] age;
      age = sq_ftq_age(FtqIdxBits'(e), head_q.idx, Entries);
      shadow_live[e] = (shadow_q[e] == ShadowLive);
      window_live[e] = DistBits'(age) < bpu_dist_head;
      squash_mask[e] = redirect_i.valid && window_live[e] && age > redirect_age;
      if (shadow_live[e]) live_count++;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Entries; e++) shadow_q[e] <= ShadowFree;
      allocated_count_q <= 0;
      committed_count_q <= 0;
      squashed_count_q  <= 0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (squash_mask[e]) shadow_q[e] <= ShadowFree;
      end
      if (update_read || update_skip) shadow_q[update_ptr_entry] <= ShadowFree;
      for (int lane = 0; lane < CommitWidth; lane++) begin
        if (CommitCountBits'(lane) < commit_count) shadow_q[commit_entry[lane]] <= ShadowCommitted;
      end
      if (alloc_fire) shadow_q[bpu_entry] <= ShadowLive;
      allocated_count_q <= allocated_count_q + (alloc_fire ? 1 : 0);
      committed_count_q <= committed_count_q + int'(commit_count);
      squashed_count_q  <= squashed_count_q + $countones(squash_mask);
    end
  end

  a_shadow_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_fire |-> shadow_q[bpu_entry] == ShadowFree)
  else $error("FTQ allocates entry %0d that is still in use", bpu_q.idx);

  for (genvar lane = 0; lane < CommitWidth; lane++) begin : g_shadow_commit
    a_shadow_commit_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        CommitCountBits'(lane) < commit_count |-> shadow_q[commit_entry[lane]] == ShadowLive)
    else $error("FTQ commits entry %0d on lane %0d, which is not live", commit_entry[lane], lane);
  end

  a_shadow_squash_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (squash_mask & ~shadow_live) == '0)
  else $error("FTQ squashes an entry that is not live");

  a_shadow_retire_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_read || update_skip |-> shadow_q[update_ptr_entry] == ShadowCommitted)
  else $error("FTQ retires entry %0d before its commit", update_ptr_q.idx);

  a_shadow_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_live == window_live)
  else $error("FTQ live entries differ from the commit to BPU window");

  a_shadow_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      allocated_count_q == committed_count_q + squashed_count_q + live_count)
  else $error("FTQ allocations are not all committed, squashed or live");

  // A back-end or pre-decode redirect names a block whose metadata S2 has written, or the block in
  // S2. The restore reads that metadata, and an S2 write beside a redirect is dropped as squashed.
  logic [Entries-1:0] shadow_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_written_q <= '0;
    end else begin
      if (s2_direct || s2_park) shadow_written_q[s2_entry] <= 1'b1;
      if (alloc_fire) shadow_written_q[bpu_entry] <= 1'b0;
    end
  end

  a_redirect_after_s2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_i.valid && redirect_i.src != SqSrcOverride |->
      redirect_s2_same || (fits(
      redirect_entry
  ) && shadow_written_q[redirect_entry]))
  else $error("FTQ redirect names entry %0d before its S2", redirect_idx);
`endif

endmodule
