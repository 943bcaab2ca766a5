// Micro-op cache fill: build records and the one-line fill buffer.
// A block that leaves F2 for the build leaves a record with everything its lines need except the
// micro-ops. Its rows come out of F4 in order, one line each, and the first row of a block is
// recognised by the offset of its first micro-op. A row goes into the fill buffer when the buffer
// is free or written in the same cycle, else the block's fill is dropped. Records and the buffer
// are cancelled by fence.i and by an eviction of the cache line their bytes came from, or of any
// way of the previous line's set when the block starts with an edge instruction from there. A stub
// block, which holds only the first half of an edge instruction, takes that instruction from the
// first row of the next block and moves it to its own last halfword.
module sq_uopc_fill
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned DecodeWidth = Cfg.DecodeWidth,
    localparam int unsigned UopBits = $bits(sq_uop_t) - FtqIdxBits,
    localparam int unsigned IcWayBits = $clog2(Cfg.IcacheWays),
    localparam int unsigned IcSetBits = $clog2(
        Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.IcacheLineBytes)
    )
) (
    input logic clk_i,
    input logic rst_ni,

    // Blocks leaving F2 for the build
    input logic                           blk_valid_i,
    input sq_ftq_idx_t                    blk_idx_i,
    input sq_vaddr_t                      blk_pc_i,
    input sq_ppn_t                        blk_ppn_i,
    input logic           [IcWayBits-1:0] blk_way_i,
    input logic                           blk_pend_i,
    input sq_pd_summary_t                 blk_summary_i,
    input sq_hw_t                         blk_end_i,
    input logic                           blk_trail_valid_i,
    input logic           [         15:0] blk_trail_half_i,
    input logic                           blk_has_second_i,
    input logic                           blk_stub_i,

    // Rows leaving F4
    input logic                      row_valid_i,
    input logic    [DecodeWidth-1:0] row_lanes_i,
    input sq_uop_t [DecodeWidth-1:0] row_uop_i,

    // Redirect, FTQ order and cancels
    input sq_redirect_t redirect_i,
    input sq_ftq_idx_t ftq_head_i,
    input logic cancel_all_i,
    input logic evict_valid_i,
    input logic [IcSetBits-1:0] evict_set_i,
    input logic [IcWayBits-1:0] evict_way_i,

    // Fill buffer
    output logic buf_valid_o,
    output logic buf_second_o,
    output logic buf_has_second_o,
    output sq_vaddr_t buf_pc_o,
    output sq_ppn_t buf_ppn_o,
    output logic [IcWayBits-1:0] buf_way_o,
    output logic buf_pend_o,
    output sq_pd_summary_t buf_summary_o,
    output sq_hw_t buf_end_o,
    output logic buf_trail_valid_o,
    output logic [15:0] buf_trail_half_o,
    output logic buf_stub_o,
    output logic [DecodeWidth-1:0] buf_lanes_o,
    output logic [DecodeWidth-1:0][UopBits-1:0] buf_uop_o,
    output logic buf_full_o,
    output logic buf_evict_match_o,
    input logic buf_written_i
);

  localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes);
  localparam int unsigned LineOffsetBits = $clog2(Cfg.IcacheLineBytes);
  localparam int unsigned Records = 2;
  localparam int unsigned PlaceBits = LineOffsetBits + IcSetBits - PacketBits;
  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;

  typedef struct packed {
    sq_ftq_idx_t idx;
    sq_vaddr_t pc;
    sq_ppn_t ppn;
    logic [IcWayBits-1:0] way;
    logic pend;
    sq_pd_summary_t summary;
    sq_hw_t end_offset;
    logic trail_valid;
    logic [15:0] trail_half;
    logic has_second;
    logic stub;
  } record_t;

  // An eviction takes the bytes of a block's line, those of the line before it when the block
  // starts with an edge instruction from there, and those of the line after it when a stub ends
  // its line
  function automatic logic evicts(
      input logic evict_valid, input logic [IcSetBits-1:0] evict_set,
      input logic [IcWayBits-1:0] evict_way, input logic [PlaceBits-1:0] place,
      input logic [IcWayBits-1:0] way, input logic pend, input logic stub);
    logic [IcSetBits-1:0] line_set;
    logic edge_before;
    logic stub_after;
    line_set = place[PlaceBits-1-:IcSetBits];
    edge_before = pend && (place[LineOffsetBits-PacketBits-1:0] == '0);
    stub_after = stub && (place[LineOffsetBits-PacketBits-1:0] == '1);
    return evict_valid && (({evict_set, evict_way} == {line_set, way}) ||
                           (edge_before && (evict_set + 1'b1 == line_set)) ||
                           (stub_after && (evict_set == line_set + 1'b1)));
  endfunction

  // Records
  logic [Records-1:0] rec_valid_q;
  record_t [Records-1:0] rec_q;
  logic first_done_q;
  logic [Records-1:0] rec_live;

  // A back-end redirect that names a block cuts its rows, and any other squash removes them
  always_comb begin
    for (int r = 0; r < Records; r++) begin
      rec_live[r] = rec_valid_q[r] && !cancel_all_i && !evicts(
        evict_valid_i,
        evict_set_i,
        evict_way_i,
        rec_q[r].pc[PacketBits+:PlaceBits],
        rec_q[r].way,
        rec_q[r].pend,
        rec_q[r].stub
      ) && !sq_squashes_block(
        redirect_i, rec_q[r].idx, ftq_head_i, Cfg.FtqEntries
      ) && !(redirect_i.valid && redirect_i.src == SqSrcBackend &&
             redirect_i.ftq_idx == rec_q[r].idx);
    end
  end

  // Row of the oldest record
  record_t head;
  logic head_live;
  logic row_match;
  logic row_first;
  logic head_stale;
  sq_offset_t first_offset;

  assign head = rec_q[0];
  assign head_live = rec_live[0];
  assign first_offset = head.pend ? sq_offset_t'(-1) : sq_offset_t'(head.pc[PacketBits-1:1]);
  assign row_match = row_valid_i && head_live && !head.stub && (row_uop_i[0].ftq_idx == head.idx);
  assign row_first = row_uop_i[0].offset == first_offset;

  // The stub's instruction is the edge micro-op that starts the next block's first row, taken only
  // when it is one 32-bit instruction that is neither a control transfer nor an exception. The
  // predictors see a control transfer at offset 0 of the next block. A fused pair is left out
  // because the hit serves one halfword past the packet and the next block skips only one.
  logic stub_match;
  logic stub_single;
  logic load_stub;
  sq_uop_t stub_uop;

  assign stub_single = (row_uop_i[0].len_hw == 3'd2) && !(row_uop_i[0].cls inside {
      SqUopBranch, SqUopJal, SqUopJalr, SqUopFusedLi, SqUopFusedCall, SqUopException
  });
  assign stub_match = row_valid_i && head_live && head.stub && (row_uop_i[0].ftq_idx == sq_ftq_next(
      head.idx, Cfg.FtqEntries
  )) && (row_uop_i[0].offset == sq_offset_t'(-1)) && stub_single;

  always_comb begin
    stub_uop = row_uop_i[0];
    stub_uop.offset = sq_offset_t'(Halfwords - 1);
  end
  assign head_stale = row_valid_i && head_live && !row_match && !load_stub && (sq_ftq_age(
      head.idx, ftq_head_i, Cfg.FtqEntries
  ) < sq_ftq_age(
      row_uop_i[0].ftq_idx, ftq_head_i, Cfg.FtqEntries
  ));

  // Buffer load
  logic buf_valid_q;
  logic buf_free;
  logic load_first;
  logic load_second;
  logic pop;
  logic buf_cancel;

  assign buf_free = !buf_valid_q || buf_written_i;
  assign load_first = row_match && row_first && !first_done_q && buf_free;
  assign load_second = row_match && !row_first && first_done_q && buf_free;
  assign load_stub = stub_match && buf_free;

  // A record leaves with its last row, with a row it cannot use, or when it goes stale
  assign pop = head_stale || load_stub ||
      (row_match && (!head.has_second || first_done_q || !load_first));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q  <= '0;
      first_done_q <= 1'b0;
    end else begin
      logic [Records-1:0] keep;
      record_t [Records-1:0] shifted;
      keep = rec_live;
      shifted = rec_q;
      if (pop) keep[0] = 1'b0;

      // The next block's first row goes to the stub or passes while the stub is the oldest record,
      // so that block's own record goes too
      if (row_valid_i && head_live && head.stub && rec_q[1].idx == row_uop_i[0].ftq_idx)
        keep[1] = 1'b0;

      // Compact, then append. A stub has no rows of its own and stays until the next block's first
      // row, so a third block can leave F2 meanwhile, and it is not installed.
      if (!keep[0]) begin
        keep[0] = keep[1];
        keep[1] = 1'b0;
        shifted[0] = rec_q[1];
      end
      if (blk_valid_i) begin
        if (!keep[0]) begin
          keep[0] = 1'b1;
          shifted[0] = '{
              idx: blk_idx_i,
              pc: blk_pc_i,
              ppn: blk_ppn_i,
              way: blk_way_i,
              pend: blk_pend_i,
              summary: blk_summary_i,
              end_offset: blk_end_i,
              trail_valid: blk_trail_valid_i,
              trail_half: blk_trail_half_i,
              has_second: blk_has_second_i,
              stub: blk_stub_i
          };
        end else if (!keep[1]) begin
          keep[1] = 1'b1;
          shifted[1] = '{
              idx: blk_idx_i,
              pc: blk_pc_i,
              ppn: blk_ppn_i,
              way: blk_way_i,
              pend: blk_pend_i,
              summary: blk_summary_i,
              end_offset: blk_end_i,
              trail_valid: blk_trail_valid_i,
              trail_half: blk_trail_half_i,
              has_second: blk_has_second_i,
              stub: blk_stub_i
          };
        end
      end
      rec_valid_q <= keep;
      rec_q <= shifted;

      if (pop || !head_live) first_done_q <= 1'b0;
      else if (load_first && head.has_second) first_done_q <= 1'b1;
    end
  end

  // Fill buffer
  logic buf_second_q;
  record_t buf_rec_q;
  logic [DecodeWidth-1:0] buf_lanes_q;
  logic [DecodeWidth-1:0][UopBits-1:0] buf_uop_q;

  assign buf_cancel = cancel_all_i || evicts(
      evict_valid_i,
      evict_set_i,
      evict_way_i,
      buf_rec_q.pc[PacketBits+:PlaceBits],
      buf_rec_q.way,
      buf_rec_q.pend,
      buf_rec_q.stub
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= 1'b0;
    end else if (load_first || load_second || load_stub) begin
      buf_valid_q <= 1'b1;
    end else if (buf_written_i || buf_cancel) begin
      buf_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_first || load_second) begin
      buf_second_q <= load_second;
      buf_rec_q <= head;
      buf_lanes_q <= row_lanes_i;
      for (int lane = 0; lane < DecodeWidth; lane++) begin
        buf_uop_q[lane] <= UopBits'(row_uop_i[lane]);
      end
    end else if (load_stub) begin
      buf_second_q <= 1'b0;
      buf_rec_q <= head;
      buf_lanes_q <= DecodeWidth'(1);
      buf_uop_q <= '0;
      buf_uop_q[0] <= UopBits'(stub_uop);
    end
  end

  assign buf_valid_o = buf_valid_q && !buf_cancel;
  assign buf_full_o = buf_valid_q;
  assign buf_evict_match_o = evicts(
      1'b1,
      evict_set_i,
      evict_way_i,
      buf_rec_q.pc[PacketBits+:PlaceBits],
      buf_rec_q.way,
      buf_rec_q.pend,
      buf_rec_q.stub
  );
  assign buf_second_o = buf_second_q;
  assign buf_has_second_o = buf_rec_q.has_second;
  assign buf_pc_o = buf_rec_q.pc;
  assign buf_ppn_o = buf_rec_q.ppn;
  assign buf_way_o = buf_rec_q.way;
  assign buf_pend_o = buf_rec_q.pend;
  assign buf_summary_o = buf_rec_q.summary;
  assign buf_end_o = buf_rec_q.end_offset;
  assign buf_trail_valid_o = buf_rec_q.trail_valid;
  assign buf_trail_half_o = buf_rec_q.trail_half;
  assign buf_stub_o = buf_rec_q.stub;
  assign buf_lanes_o = buf_lanes_q;
  assign buf_uop_o = buf_uop_q;

  // Fields not needed here
  logic unused_buf_idx;
  assign unused_buf_idx = ^{buf_rec_q.idx, stub_uop.ftq_idx};

  // Assertions
  a_records_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_q[1] |-> rec_valid_q[0])
  else $error("sq_uopc_fill: second record without a first");

  a_record_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      blk_valid_i && rec_live[0] && rec_live[1] && !pop |-> rec_q[0].stub || rec_q[1].stub)
  else $error("sq_uopc_fill: a third block between F2 and the fill, with no stub");

  a_stub_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      blk_valid_i && blk_stub_i |-> !blk_has_second_i)
  else $error("sq_uopc_fill: a stub block with two lines");

  a_written_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_written_i |-> buf_valid_o)
  else $error("sq_uopc_fill: write of an empty fill buffer");

  a_row_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i |-> row_lanes_i[0] && ((row_lanes_i & (row_lanes_i + 1'b1)) == '0))
  else $error("sq_uopc_fill: row lanes are not packed");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rec_valid_q, buf_valid_q, first_done_q}
  ))
  else $error("sq_uopc_fill: unknown control state");

endmodule
