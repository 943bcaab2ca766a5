// Micro-op queue between F4 and the back end. The oldest micro-ops sit in a head row that drives
// the port from flops, and the rest wait in a circular body with one bank per lane, which rows
// enter and leave through rotations by the tail and head positions. A head row that leaves or is
// empty refills in the same cycle from the body and then from the input row, so a write into an
// empty queue lands in the head row at once. A redirect truncates the tail, which is counted, not
// searched. Rows from the micro-op cache go to the body only, so that the late hit stays off the
// head row refill. Such a block can arrive while it is still in S1, and its micro-ops then wait at
// the tail and are counted out of the refill until S2 reports the block in the next cycle.
module sq_uopq
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter int unsigned InWidth = Cfg.DecodeWidth,
    parameter int unsigned HitWidth = 2 * Cfg.DecodeWidth,
    localparam int unsigned DecodeWidth = Cfg.DecodeWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // From F4
    input logic [InWidth-1:0] in_valid_i,
    input sq_uop_t [InWidth-1:0] in_uop_i,
    output logic in_ready_o,

    // Micro-op cache hits, one block per row
    input logic [HitWidth-1:0] hit_valid_i,
    input sq_uop_t [HitWidth-1:0] hit_uop_i,
    output logic hit_ready_o,

    // Redirect, FTQ order, allocation and S2 results
    input sq_redirect_t redirect_i,
    input sq_ftq_idx_t  ftq_head_i,
    input logic         alloc_valid_i,
    input sq_ftq_idx_t  alloc_idx_i,
    input logic         s2_valid_i,
    input sq_ftq_idx_t  s2_idx_i,

    // A kept override cuts a held block at its final end
    input  sq_ftq_idx_t probe_idx_i,
    output logic        probe_held_o,
    input  logic        trim_valid_i,
    input  sq_hw_t      trim_end_i,

    // To the back end
    output logic [DecodeWidth-1:0] out_valid_o,
    output sq_uop_t [DecodeWidth-1:0] out_uop_o,
    input logic out_ready_i,
    output logic [4:0] delivered_o
);

  localparam int unsigned BodyDepth = Cfg.UopqEntries - DecodeWidth;
  localparam int unsigned PtrBits = $clog2(BodyDepth);
  localparam int unsigned CountBits = $clog2(BodyDepth + 1);
  localparam int unsigned RowWidth = (HitWidth > InWidth) ? HitWidth : InWidth;
  localparam int unsigned SumBits = $clog2(BodyDepth + RowWidth + 1);
  localparam int unsigned WideBits = $clog2(2 * BodyDepth);
  localparam int unsigned DeliveredBits = 5;
  localparam int unsigned HeldBlocks = 2;
  localparam int unsigned BankBits = $clog2(DecodeWidth);
  localparam int unsigned BodyRows = BodyDepth / DecodeWidth;
  localparam int unsigned RowBits = PtrBits - BankBits;
  localparam int unsigned RowSlices = (RowWidth + DecodeWidth - 1) / DecodeWidth;

  typedef logic [SumBits-1:0] sum_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [RowBits-1:0] row_t;
  typedef sq_uop_t [DecodeWidth-1:0] bank_uop_t;
  typedef logic [DecodeWidth-1:0] bank_bits_t;

  function automatic logic [PtrBits-1:0] wrap(input logic [WideBits-1:0] position);
    return (position >= WideBits'(BodyDepth)) ? PtrBits'(position - WideBits'(BodyDepth)) :
        PtrBits'(position);
  endfunction

  // Body banks. Queue position p sits in bank p mod DecodeWidth, row p / DecodeWidth, which is
  // entry p of body_q, so a row of lanes reaches its banks through one rotation.
  function automatic row_t row_step(input row_t row, input logic [RowBits:0] step);
    logic [RowBits+1:0] next;
    next = (RowBits + 2)'(row) + (RowBits + 2)'(step);
    if (next >= (RowBits + 2)'(BodyRows)) next = next - (RowBits + 2)'(BodyRows);
    return row_t'(next);
  endfunction

  // State
  logic [DecodeWidth-1:0] head_valid_q;
  sq_uop_t [DecodeWidth-1:0] head_uop_q;
  sq_uop_t [BodyDepth-1:0] body_q;
  logic [PtrBits-1:0] body_read_q;
  logic [CountBits-1:0] body_count_q;

  // Redirect kill, micro-op granular. Every entry is compared with the redirect index directly,
  // using which side of the FTQ head each lies on, instead of subtracting the head from both.
  // This keeps the late redirect a few levels from the head row.
  logic redirect_wrapped;

  assign redirect_wrapped = redirect_i.ftq_idx < ftq_head_i;

  // The function reads no module signal, so that the assertion below can call it. In a concurrent
  // assertion only the arguments of a function are sampled, and a signal read inside it would be
  // seen after the updates of the sampling edge.
  function automatic logic squashes_block(input sq_redirect_t redirect, input sq_ftq_idx_t head,
                                          input logic head_wrapped, input sq_ftq_idx_t ftq_idx);
    logic wrapped;
    logic younger;
    wrapped = ftq_idx < head;
    younger = (wrapped == head_wrapped) ? (ftq_idx > redirect.ftq_idx) : wrapped;
    return redirect.valid && (younger ||
        (redirect.src == SqSrcOverride && ftq_idx == redirect.ftq_idx && !redirect.keep));
  endfunction

  function automatic logic kill_uop(input sq_ftq_idx_t ftq_idx, input sq_offset_t offset,
                                    input logic [2:0] len_hw, input logic trim_valid,
                                    input sq_hw_t trim_end);
    logic signed [OffsetBits:0] last;
    logic same;
    logic past;
    last = (OffsetBits + 1)'(offset) + (OffsetBits + 1)'(len_hw) - 1'b1;
    same = ftq_idx == redirect_i.ftq_idx;
    past = (offset > redirect_i.offset) ||
        ((redirect_i.kind == SqRedirReplay || redirect_i.kind == SqRedirTrap) &&
         offset == redirect_i.offset);
    return squashes_block(
        redirect_i, ftq_head_i, redirect_wrapped, ftq_idx
    ) || (redirect_i.valid && redirect_i.src == SqSrcBackend && same && past) ||
        (trim_valid && same && last > $signed(
        (OffsetBits + 1)'(trim_end)
    ));
  endfunction

  // Handshakes
  logic deliver;
  logic hold;
  logic write;
  logic hit_write;
  logic [PtrBits-1:0] body_write;

  logic live_q;

  assign deliver = out_ready_i && head_valid_q[0];
  assign hold = head_valid_q[0] && !out_ready_i;

  // Ready rises one cycle after reset ends, so no handshake depends on the reset net itself.
  // The assertions are gated by the same flop for the same reason.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign in_ready_o = live_q && (body_count_q <= CountBits'(BodyDepth - InWidth));
  assign write = in_ready_o && in_valid_i[0];
  assign hit_write = hit_ready_o && hit_valid_i[0];
  assign body_write = wrap(WideBits'(body_read_q) + WideBits'(body_count_q));

  always_comb begin
    delivered_o = '0;
    for (int lane = 0; lane < DecodeWidth; lane++) begin
      delivered_o = delivered_o + DeliveredBits'(deliver && head_valid_q[lane]);
    end
  end

  // Survivors of a redirect
  logic [DecodeWidth-1:0] head_kill;
  logic [BodyDepth-1:0] body_valid;
  logic [BodyDepth-1:0] body_kill;
  logic [InWidth-1:0] in_kill;
  logic [InWidth-1:0] in_keep;
  logic [HitWidth-1:0] hit_kill;
  logic [HitWidth-1:0] hit_keep;
  sum_t body_keep_count;
  sum_t in_keep_count;
  sum_t hit_keep_count;

  // Survivors of the body are counted from the first killed entry, found as a kill whose
  // predecessor survives. The distances from the read pointer come from flops.
  logic [BodyDepth-1:0] body_cut;
  logic [CountBits-1:0] body_distance[BodyDepth];
  logic [CountBits-1:0] body_cut_count;

  always_comb begin
    for (int entry = 0; entry < BodyDepth; entry++) begin
      body_distance[entry] =
          CountBits'(wrap(WideBits'(entry + BodyDepth) - WideBits'(body_read_q)));
    end
  end

  always_comb begin
    for (int lane = 0; lane < DecodeWidth; lane++) begin
      head_kill[lane] = head_valid_q[lane] && kill_uop(
        head_uop_q[lane].ftq_idx,
        head_uop_q[lane].offset,
        head_uop_q[lane].len_hw,
        trim_valid_i,
        trim_end_i
      );
    end
    for (int entry = 0; entry < BodyDepth; entry++) begin
      body_valid[entry] = body_distance[entry] < body_count_q;
      body_kill[entry] = body_valid[entry] &&
          kill_uop(body_q[entry].ftq_idx, body_q[entry].offset, body_q[entry].len_hw, trim_valid_i,
                   trim_end_i);
    end
    for (int lane = 0; lane < InWidth; lane++) begin
      in_kill[lane] = kill_uop(
        in_uop_i[lane].ftq_idx,
        in_uop_i[lane].offset,
        in_uop_i[lane].len_hw,
        trim_valid_i,
        trim_end_i
      );
      in_keep[lane] = write && in_valid_i[lane] && !in_kill[lane];
    end
    for (int lane = 0; lane < HitWidth; lane++) begin
      hit_kill[lane] = kill_uop(
        hit_uop_i[lane].ftq_idx,
        hit_uop_i[lane].offset,
        hit_uop_i[lane].len_hw,
        trim_valid_i,
        trim_end_i
      );
      hit_keep[lane] = hit_write && hit_valid_i[lane] && !hit_kill[lane];
    end

    body_cut_count = '0;
    for (int entry = 0; entry < BodyDepth; entry++) begin
      body_cut[entry] = body_kill[entry] &&
          ((PtrBits'(entry) == body_read_q) || !body_kill[(entry+BodyDepth-1)%BodyDepth]);
      body_cut_count |= body_cut[entry] ? body_distance[entry] : '0;
    end
    body_keep_count = (body_cut != '0) ? sum_t'(body_cut_count) : sum_t'(body_count_q);
    in_keep_count   = '0;
    for (int lane = 0; lane < InWidth; lane++) begin
      in_keep_count = in_keep_count + sum_t'(in_keep[lane]);
    end
    hit_keep_count = '0;
    for (int lane = 0; lane < HitWidth; lane++) begin
      hit_keep_count = hit_keep_count + sum_t'(hit_keep[lane]);
    end
  end

  // Blocks in S1. S2 follows allocation two cycles later and never stalls, and a block reaches F1
  // no earlier than the cycle after its allocation, so a hit waits only for the block that was
  // allocated in the previous cycle. Indices are not compared with the last S2 report, because
  // that index may lie a whole FTQ ahead of the hit and would then alias it. A redirect clears S1,
  // so a hit that survives one does not wait.
  logic s1_valid_q;
  sq_ftq_idx_t s1_idx_q;
  logic in_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= alloc_valid_i && !redirect_i.valid;
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) s1_idx_q <= alloc_idx_i;
  end

  assign in_wait = hit_write && !redirect_i.valid && s1_valid_q &&
      (hit_uop_i[0].ftq_idx == s1_idx_q);

  // Blocks held for S2, youngest micro-ops of the queue
  logic [HeldBlocks-1:0] held_valid_q;
  sq_ftq_idx_t [HeldBlocks-1:0] held_idx_q;
  sum_t [HeldBlocks-1:0] held_count_q;
  logic [HeldBlocks-1:0] held_stay;
  logic hit_placed;
  sum_t still_held;
  sum_t held_total_q;

  always_comb begin
    still_held = '0;
    for (int entry = 0; entry < HeldBlocks; entry++) begin
      held_stay[entry] = held_valid_q[entry] &&
          !squashes_block(redirect_i, ftq_head_i, redirect_wrapped, held_idx_q[entry]) &&
          !(s2_valid_i && s2_idx_i == held_idx_q[entry]) &&
          !(redirect_i.valid && redirect_i.ftq_idx == held_idx_q[entry]);
      if (held_stay[entry]) still_held = still_held + held_count_q[entry];
    end
    held_total_q = '0;
    for (int entry = 0; entry < HeldBlocks; entry++) begin
      if (held_valid_q[entry]) held_total_q = held_total_q + held_count_q[entry];
    end
  end

  assign hit_ready_o = live_q && (body_count_q <= CountBits'(BodyDepth - HitWidth)) &&
      !(&held_valid_q);
  assign hit_placed = in_wait && hit_keep_count != '0;

  always_comb begin
    probe_held_o = 1'b0;
    for (int entry = 0; entry < HeldBlocks; entry++) begin
      probe_held_o |= held_valid_q[entry] && (held_idx_q[entry] == probe_idx_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
    end else begin
      logic placed;
      placed = !hit_placed;
      for (int entry = 0; entry < HeldBlocks; entry++) begin
        held_valid_q[entry] <= held_stay[entry];
        if (!held_stay[entry] && !placed) begin
          held_valid_q[entry] <= 1'b1;
          placed = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    logic placed;
    placed = !hit_placed;
    for (int entry = 0; entry < HeldBlocks; entry++) begin
      if (!held_stay[entry] && !placed) begin
        held_idx_q[entry]   <= hit_uop_i[0].ftq_idx;
        held_count_q[entry] <= hit_keep_count;
        placed = 1'b1;
      end
    end
  end

  // Next occupancy. Program order makes every kill a suffix, so survivors can simply be counted,
  // and the held micro-ops are the last of them. A hit row is not ready before the next cycle.
  sum_t total;
  sum_t released;
  sum_t ready_count;
  sum_t take;
  sum_t remain;
  logic [DecodeWidth-1:0] refill;

  always_comb begin
    total = body_keep_count + in_keep_count + hit_keep_count;
    released = body_keep_count + in_keep_count;
    ready_count = released - still_held;
    if (hold) take = '0;
    else if (ready_count > sum_t'(DecodeWidth)) take = sum_t'(DecodeWidth);
    else take = ready_count;
    if (ready_count > sum_t'(DecodeWidth)) remain = hit_keep_count + released - sum_t'(DecodeWidth);
    else remain = hit_keep_count + still_held;
  end

  // The occupancy register takes the survivors less the lanes that refill, which equals the sums
  // above (a_count_next). Survivors of the row are a prefix, so their count comes from the cut
  // lane, and a cut body leaves no row survivor. This keeps the adders above off the kill.
  logic [RowWidth-1:0] row_keep;
  logic [RowWidth:0] row_edge;
  logic [DecodeWidth:0] refill_edge;
  sum_t row_keep_count;
  sum_t kept;
  sum_t taken;
  sum_t count_next;

  always_comb begin
    for (int lane = 0; lane < RowWidth; lane++) begin
      row_keep[lane] = (lane < InWidth && in_keep[lane]) || (lane < HitWidth && hit_keep[lane]);
    end
    row_edge = {1'b0, row_keep} ^ {row_keep, 1'b1};
    row_keep_count = '0;
    for (int count = 0; count <= RowWidth; count++) begin
      row_keep_count |= row_edge[count] ? sum_t'(count) : '0;
    end
    kept = (body_cut != '0) ? sum_t'(body_cut_count) : sum_t'(body_count_q) + row_keep_count;

    refill_edge = {1'b0, refill} ^ {refill, 1'b1};
    taken = '0;
    for (int count = 0; count <= DecodeWidth; count++) begin
      taken |= refill_edge[count] ? sum_t'(count) : '0;
    end
    count_next = kept - taken;
  end

  // Read pointer for every take count, from flops. The loaded lanes select one, because they
  // settle before the take count itself and are its thermometer code (a_refill_count).
  logic [DecodeWidth+1:0] loaded;
  logic [PtrBits-1:0] read_next;

  always_comb begin
    loaded = {1'b0, refill, 1'b1};
    read_next = '0;
    for (int count = 0; count <= DecodeWidth; count++) begin
      if (loaded[count] && !loaded[count+1]) begin
        read_next |= wrap(WideBits'(body_read_q) + WideBits'(count));
      end
    end
  end

  // Head lanes to load. Survivors are a prefix of the queue order (body, then input row), and the
  // held micro-ops that stay are the last of them, so a lane loads when the position that lies the
  // staying held count past it holds a survivor. For each set of staying blocks, the window of body
  // positions is read from the banks and the input lanes are picked by selects that come from
  // flops, which leaves the redirect only to pick among prepared windows.
  localparam int unsigned HeldSets = 2 ** HeldBlocks;
  localparam int unsigned InSpan = DecodeWidth + InWidth - 1;

  sum_t [HeldSets-1:0] held_offset;
  bank_t [HeldSets-1:0] start_bank;
  bank_bits_t [HeldSets-1:0] bank_alive;
  bank_bits_t [HeldSets-1:0] lane_in_body;
  bank_bits_t [HeldSets-1:0] window_alive;
  logic [HeldSets-1:0][InSpan-1:0] in_start;
  logic [DecodeWidth-1:0][HeldSets-1:0] lane_survives;

  always_comb begin
    for (int set = 0; set < HeldSets; set++) begin
      logic [PtrBits-1:0] start;
      held_offset[set] = '0;
      for (int entry = 0; entry < HeldBlocks; entry++) begin
        if (set[entry]) held_offset[set] = held_offset[set] + held_count_q[entry];
      end

      start = wrap(WideBits'(body_read_q) + WideBits'(held_offset[set]));
      start_bank[set] = start[BankBits-1:0];
      for (int bank = 0; bank < DecodeWidth; bank++) begin
        row_t row;
        row = row_step(start[PtrBits-1:BankBits], (RowBits + 1)'(bank_t'(bank) < start_bank[set]));
        bank_alive[set][bank] = !body_kill[row*DecodeWidth+bank];
      end

      for (int lane = 0; lane < DecodeWidth; lane++) begin
        lane_in_body[set][lane] = held_offset[set] + sum_t'(lane) < sum_t'(body_count_q);
      end
      for (int shift = 0; shift < InSpan; shift++) begin
        in_start[set][shift] = held_offset[set] + sum_t'(DecodeWidth - 1) ==
            sum_t'(body_count_q) + sum_t'(shift);
      end
    end
  end

  for (genvar set = 0; set < HeldSets; set++) begin : g_window
    sq_rotate #(
        .elem_t(logic),
        .Lanes (DecodeWidth),
        .Down  (1'b1)
    ) u_rotate (
        .lanes_i (bank_alive[set]),
        .amount_i(start_bank[set]),
        .lanes_o (window_alive[set])
    );
  end

  always_comb begin
    for (int lane = 0; lane < DecodeWidth; lane++) begin
      for (int set = 0; set < HeldSets; set++) begin
        lane_survives[lane][set] = 1'b0;
        if (lane_in_body[set][lane]) begin
          lane_survives[lane][set] = window_alive[set][lane];
        end else begin
          for (int in_lane = 0; in_lane < InWidth; in_lane++) begin
            lane_survives[lane][set] |=
                in_start[set][in_lane+DecodeWidth-1-lane] && in_keep[in_lane];
          end
        end
      end
      refill[lane] = !hold && lane_survives[lane][held_stay];
    end
  end

  // Every input lane is written at the tail, also one that goes straight to the head row, whose
  // slot the read pointer then skips. The slots past the tail are free, so a killed lane is harmless.
  // The hit row is written there in every cycle without an F4 row while a whole row fits, hit or
  // not, because the hit is decided late in F1 and must stay off the enables of the body.
  logic hit_room;

  assign hit_room = body_count_q <= CountBits'(BodyDepth - HitWidth);

  // Row to write, in slices of the decode width, each rotated from lanes to banks
  bank_t write_bank;
  row_t write_row;
  bank_uop_t [RowSlices-1:0] lane_uop;
  bank_bits_t [RowSlices-1:0] lane_write;
  bank_uop_t [RowSlices-1:0] slice_uop;
  bank_bits_t [RowSlices-1:0] slice_write;

  assign write_bank = body_write[BankBits-1:0];
  assign write_row  = body_write[PtrBits-1:BankBits];

  always_comb begin
    for (int slice = 0; slice < RowSlices; slice++) begin
      for (int bank = 0; bank < DecodeWidth; bank++) begin
        int lane;
        lane = slice * DecodeWidth + bank;
        lane_uop[slice][bank] = '0;
        lane_write[slice][bank] = 1'b0;
        if (lane < HitWidth) begin
          lane_uop[slice][bank]   = hit_uop_i[lane];
          lane_write[slice][bank] = !write && hit_room;
        end
        if (lane < InWidth) begin
          if (write || lane >= HitWidth) lane_uop[slice][bank] = in_uop_i[lane];
          if (write) lane_write[slice][bank] = in_valid_i[lane];
        end
      end
    end
  end

  for (genvar slice = 0; slice < RowSlices; slice++) begin : g_slice
    sq_rotate #(
        .elem_t(sq_uop_t),
        .Lanes (DecodeWidth),
        .Down  (1'b0)
    ) u_rotate_uop (
        .lanes_i (lane_uop[slice]),
        .amount_i(write_bank),
        .lanes_o (slice_uop[slice])
    );

    sq_rotate #(
        .elem_t(logic),
        .Lanes (DecodeWidth),
        .Down  (1'b0)
    ) u_rotate_write (
        .lanes_i (lane_write[slice]),
        .amount_i(write_bank),
        .lanes_o (slice_write[slice])
    );
  end

  // Head row refill: body entries first, then the input row past them. Each bank reads the row of
  // its first position at or after the read pointer, and a bank past the occupancy takes the lane
  // of the input row that the write rotation brought to it. The occupancy before the redirect
  // picks, to keep the kill off the data path. A cut body kills the whole input row, so the lanes
  // where the two counts differ are never valid.
  bank_t read_bank;
  row_t read_row;
  bank_uop_t bank_uop;
  sq_uop_t [DecodeWidth-1:0] refill_uop;

  assign read_bank = body_read_q[BankBits-1:0];
  assign read_row  = body_read_q[PtrBits-1:BankBits];

  always_comb begin
    for (int bank = 0; bank < DecodeWidth; bank++) begin
      row_t  row;
      bank_t distance;
      row = row_step(read_row, (RowBits + 1)'(bank_t'(bank) < read_bank));
      distance = bank_t'(bank) - read_bank;
      bank_uop[bank] = body_q[row*DecodeWidth+bank];
      if (body_count_q < CountBits'(DecodeWidth) && CountBits'(distance) >= body_count_q) begin
        bank_uop[bank] = slice_uop[0][bank];
      end
    end
  end

  sq_rotate #(
      .elem_t(sq_uop_t),
      .Lanes (DecodeWidth),
      .Down  (1'b1)
  ) u_rotate_refill (
      .lanes_i (bank_uop),
      .amount_i(read_bank),
      .lanes_o (refill_uop)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      body_read_q  <= '0;
      body_count_q <= '0;
    end else if (hold) begin
      head_valid_q <= head_valid_q & ~head_kill;
      body_count_q <= CountBits'(count_next);
    end else begin
      head_valid_q <= refill;
      body_read_q  <= read_next;
      body_count_q <= CountBits'(count_next);
    end
  end

  // The whole row loads whenever it is not held. A lane that does not refill is left invalid and
  // its payload is never read, so the redirect kill stays off the load enables of the wide row.
  always_ff @(posedge clk_i) begin
    if (!hold) head_uop_q <= refill_uop;
  end

  // Body write. A bank before the write bank takes each slice one row further on.
  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < DecodeWidth; bank++) begin
      for (int slice = 0; slice < RowSlices; slice++) begin
        row_t row;
        row =
            row_step(write_row, (RowBits + 1)'(slice) + (RowBits + 1)'(bank_t'(bank) < write_bank));
        if (slice_write[slice][bank]) body_q[row*DecodeWidth+bank] <= slice_uop[slice][bank];
      end
    end
  end

  assign out_valid_o = head_valid_q;
  assign out_uop_o   = head_uop_q;

  // Assertions
  function automatic logic in_order(input sq_ftq_idx_t older_idx, input sq_offset_t older_offset,
                                    input sq_ftq_idx_t younger_idx,
                                    input sq_offset_t younger_offset);
    logic [FtqIdxBits-1:0] older_age;
    logic [FtqIdxBits-1:0] younger_age;
    older_age   = sq_ftq_age(older_idx, ftq_head_i, Cfg.FtqEntries);
    younger_age = sq_ftq_age(younger_idx, ftq_head_i, Cfg.FtqEntries);
    return (younger_age > older_age) ||
        ((younger_idx == older_idx) && (younger_offset > older_offset));
  endfunction

  logic [DecodeWidth-1:0] head_ordered;
  logic head_to_body_ordered;
  logic [BodyDepth-1:0] body_ordered;
  logic [DeliveredBits-1:0] head_count;
  sum_t body_survivors;

  always_comb begin
    sq_ftq_idx_t last_idx;
    sq_offset_t  last_offset;
    head_ordered = '1;
    last_idx = head_uop_q[0].ftq_idx;
    last_offset = head_uop_q[0].offset;
    for (int lane = 0; lane + 1 < DecodeWidth; lane++) begin
      if (head_valid_q[lane+1]) begin
        head_ordered[lane] = in_order(
          head_uop_q[lane].ftq_idx,
          head_uop_q[lane].offset,
          head_uop_q[lane+1].ftq_idx,
          head_uop_q[lane+1].offset
        );
        last_idx = head_uop_q[lane+1].ftq_idx;
        last_offset = head_uop_q[lane+1].offset;
      end
    end
    head_to_body_ordered =
        in_order(last_idx, last_offset, body_q[body_read_q].ftq_idx, body_q[body_read_q].offset);
    for (int entry = 0; entry < BodyDepth; entry++) begin
      body_ordered[entry] = in_order(
        body_q[entry].ftq_idx,
        body_q[entry].offset,
        body_q[(entry+1)%BodyDepth].ftq_idx,
        body_q[(entry+1)%BodyDepth].offset
      );
    end
    head_count = '0;
    for (int lane = 0; lane < DecodeWidth; lane++) begin
      head_count = head_count + DeliveredBits'(head_valid_q[lane]);
    end
    body_survivors = '0;
    for (int entry = 0; entry < BodyDepth; entry++) begin
      body_survivors = body_survivors + sum_t'(body_valid[entry] && !body_kill[entry]);
    end
  end

  // Flat references for the rotations: the entry at each lane's position, and what a refilling lane
  // must take
  logic [RowWidth-1:0][PtrBits-1:0] write_slot;
  logic [RowWidth-1:0] slot_written;
  sq_uop_t [RowWidth-1:0] slot_uop;
  sq_uop_t [DecodeWidth-1:0] refill_expected;

  always_comb begin
    for (int lane = 0; lane < RowWidth; lane++) begin
      write_slot[lane] = wrap(WideBits'(body_write) + WideBits'(lane));
      slot_written[lane] = write ? (lane < InWidth && in_valid_i[lane]) :
          (lane < HitWidth && hit_room);
      slot_uop[lane] = '0;
      if (lane < HitWidth) slot_uop[lane] = hit_uop_i[lane];
      if (lane < InWidth && (write || lane >= HitWidth)) slot_uop[lane] = in_uop_i[lane];
    end
    for (int lane = 0; lane < DecodeWidth; lane++) begin
      refill_expected[lane] = body_q[wrap(WideBits'(body_read_q)+WideBits'(lane))];
      for (int in_lane = 0; in_lane < InWidth; in_lane++) begin
        if (sum_t'(body_count_q) + sum_t'(in_lane) == sum_t'(lane)) begin
          refill_expected[lane] = in_uop_i[in_lane];
        end
      end
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !live_q |-> !in_ready_o && (out_valid_o == '0))
  else $error("sq_uopq: handshake active during reset");

  a_no_x :
  assert property (@(posedge clk_i) disable iff (!live_q) !$isunknown(
      {in_ready_o, out_valid_o, delivered_o, body_count_q, body_read_q}
  ))
  else $error("sq_uopq: unknown control state");

  a_body_bound :
  assert property (@(posedge clk_i) disable iff (!live_q) body_count_q <= CountBits'(BodyDepth))
  else $error("sq_uopq: body occupancy out of range");

  // The banks need whole rows, and each slice of a written row a row of its own
  if (DecodeWidth != 2 ** BankBits || BodyDepth != BodyRows * DecodeWidth ||
      RowSlices > BodyRows) begin : g_bank_shape
    a_bank_shape :
    assert property (@(posedge clk_i) 1'b0)
    else $error("sq_uopq: the body depth is not a whole number of rows of a power-of-two width");
  end

  if (BodyDepth != 2 ** PtrBits) begin : g_pointer_bound
    a_pointer_bound :
    assert property (@(posedge clk_i) disable iff (!live_q) body_read_q < PtrBits'(BodyDepth))
    else $error("sq_uopq: body read pointer out of range");
  end

  a_head_packed :
  assert property (@(posedge clk_i) disable iff (!live_q)
      (head_valid_q & (head_valid_q + 1'b1)) == '0)
  else $error("sq_uopq: head row lanes are not packed");

  a_input_packed :
  assert property (@(posedge clk_i) disable iff (!live_q) (in_valid_i & (in_valid_i + 1'b1)) == '0)
  else $error("sq_uopq: input lanes are not packed");

  a_hit_packed :
  assert property (@(posedge clk_i) disable iff (!live_q)
      (hit_valid_i & (hit_valid_i + 1'b1)) == '0)
  else $error("sq_uopq: hit lanes are not packed");

  a_one_row :
  assert property (@(posedge clk_i) disable iff (!live_q) !(write && hit_write))
  else $error("sq_uopq: an F4 row and a hit row written in one cycle");

  a_head_first :
  assert property (@(posedge clk_i) disable iff (!live_q)
      (sum_t'(body_count_q) > held_total_q) && !$past(
      hit_write
  ) |-> head_valid_q[0])
  else $error("sq_uopq: body holds released micro-ops while the head row is empty");

  a_held_in_body :
  assert property (@(posedge clk_i) disable iff (!live_q) held_total_q <= sum_t'(body_count_q))
  else $error("sq_uopq: more micro-ops held than the body holds");

  for (genvar lane = 0; lane < DecodeWidth; lane++) begin : g_head_squash
    a_squash_by_age :
    assert property (@(posedge clk_i) disable iff (!live_q) head_valid_q[lane] |-> squashes_block(
        redirect_i, ftq_head_i, redirect_wrapped, head_uop_q[lane].ftq_idx
    ) == sq_squashes_block(
        redirect_i, head_uop_q[lane].ftq_idx, ftq_head_i, Cfg.FtqEntries
    ))
    else $error("sq_uopq: the head-side compare disagrees with the FTQ age order");
  end

  a_body_survivors :
  assert property (@(posedge clk_i) disable iff (!live_q) body_keep_count == body_survivors)
  else $error("sq_uopq: body survivors differ from the count of entries not killed");

  a_held_released :
  assert property (@(posedge clk_i) disable iff (!live_q) still_held <= released)
  else $error("sq_uopq: more micro-ops held than survive the redirect");

  a_refill_count :
  assert property (@(posedge clk_i) disable iff (!live_q) refill == DecodeWidth'((1 << take) - 1))
  else $error("sq_uopq: head row refill lanes differ from the refill count");

  for (genvar lane = 0; lane < DecodeWidth; lane++) begin : g_refill_payload
    a_refill_payload :
    assert property (@(posedge clk_i) disable iff (!live_q)
        refill[lane] |-> refill_uop[lane] == refill_expected[lane])
    else $error("sq_uopq: a refilled head lane differs from the queue position it stands for");
  end

  for (genvar lane = 0; lane < RowWidth; lane++) begin : g_body_write
    a_body_write :
    assert property (@(posedge clk_i) disable iff (!live_q) slot_written[lane] |=> body_q[$past(
        write_slot[lane]
    )] == $past(
        slot_uop[lane]
    ))
    else $error("sq_uopq: a written lane did not reach the entry at its queue position");
  end

  a_read_next :
  assert property (@(posedge clk_i) disable iff (!live_q) !hold |-> read_next == wrap(
      WideBits'(body_read_q) + WideBits'(take)
  ))
  else $error("sq_uopq: next read pointer differs from the refill count");

  a_count_next :
  assert property (@(posedge clk_i) disable iff (!live_q)
      (kept == total) && (taken == take) && (count_next == (hold ? total : remain)))
  else $error("sq_uopq: occupancy from the cut lane differs from the survivor sums");

  a_hold_room :
  assert property (@(posedge clk_i) disable iff (!live_q) hit_placed |-> !(&held_stay))
  else $error("sq_uopq: a block waits for S2 with no room to hold it");

  for (genvar entry = 0; entry < HeldBlocks; entry++) begin : g_held_bound
    a_held_short :
    assert property (@(posedge clk_i) disable iff (!live_q) held_stay[entry] |=> !held_stay[entry])
    else $error("sq_uopq: a micro-op cache hit waits more than two cycles for S2");
  end

  a_hold_whole_row :
  assert property (@(posedge clk_i) disable iff (!live_q)
      hit_write |-> (hit_uop_i[HitWidth-1].ftq_idx == hit_uop_i[0].ftq_idx) ||
          !hit_valid_i[HitWidth-1])
  else $error("sq_uopq: a held row mixes blocks");

  a_write_room :
  assert property (@(posedge clk_i) disable iff (!live_q)
      write |-> (CountBits'(InWidth) + body_count_q <= CountBits'(BodyDepth)))
  else $error("sq_uopq: write without room for a full row");

  a_hit_written :
  assert property (@(posedge clk_i) disable iff (!live_q) hit_write |-> hit_room && !write)
  else $error("sq_uopq: a hit row taken without its body write");

  a_hit_room :
  assert property (@(posedge clk_i) disable iff (!live_q)
      hit_write |-> (CountBits'(HitWidth) + body_count_q <= CountBits'(BodyDepth)))
  else $error("sq_uopq: hit written without room for a full row");

  a_delivered :
  assert property (@(posedge clk_i) disable iff (!live_q)
      delivered_o == (deliver ? head_count : '0))
  else $error("sq_uopq: delivered count differs from the transfer");

  a_head_order :
  assert property (@(posedge clk_i) disable iff (!live_q) head_ordered == '1)
  else $error("sq_uopq: head row lanes out of program order");

  a_head_to_body_order :
  assert property (@(posedge clk_i) disable iff (!live_q)
      (body_count_q != '0) && head_valid_q[0] |-> head_to_body_ordered)
  else $error("sq_uopq: body entry older than the head row");

  for (genvar lane = 0; lane + 1 < DecodeWidth; lane++) begin : g_head_kill
    a_head_kill_is_truncation :
    assert property (@(posedge clk_i) disable iff (!live_q)
        head_kill[lane] && head_valid_q[lane+1] |-> head_kill[lane+1])
    else $error("sq_uopq: redirect kill in the head row is not a tail truncation");
  end

  for (genvar lane = 0; lane + 1 < InWidth; lane++) begin : g_in_kill
    a_in_kill_is_truncation :
    assert property (@(posedge clk_i) disable iff (!live_q)
        write && in_kill[lane] && in_valid_i[lane+1] |-> in_kill[lane+1])
    else $error("sq_uopq: redirect kill in the input row is not a tail truncation");
  end

  for (genvar lane = 0; lane + 1 < HitWidth; lane++) begin : g_hit_kill
    a_hit_kill_is_truncation :
    assert property (@(posedge clk_i) disable iff (!live_q)
        hit_write && hit_kill[lane] && hit_valid_i[lane+1] |-> hit_kill[lane+1])
    else $error("sq_uopq: redirect kill in the hit row is not a tail truncation");
  end

  a_kill_spans_head_to_body :
  assert property (@(posedge clk_i) disable iff (!live_q)
      hold && (head_kill != '0) |-> (body_kill == body_valid) && (!write || in_kill[0]) &&
          (!hit_write || hit_kill[0]))
  else $error("sq_uopq: a held head row is cut but younger micro-ops survive");

  a_kill_spans_body_to_input :
  assert property (@(posedge clk_i) disable iff (!live_q)
      (body_kill != '0) |-> (!write || in_kill[0]) && (!hit_write || hit_kill[0]))
  else $error("sq_uopq: the body is cut but the input row survives");

  for (genvar entry = 0; entry < BodyDepth; entry++) begin : g_body_order
    localparam int unsigned Next = (entry + 1) % BodyDepth;
    logic pair_valid;

    assign pair_valid = body_valid[entry] && body_valid[Next] && (PtrBits'(Next) != body_read_q);

    a_body_order :
    assert property (@(posedge clk_i) disable iff (!live_q) pair_valid |-> body_ordered[entry])
    else $error("sq_uopq: body entries out of program order");

    a_kill_is_truncation :
    assert property (@(posedge clk_i) disable iff (!live_q)
        pair_valid && body_kill[entry] |-> body_kill[Next])
    else $error("sq_uopq: redirect kill is not a tail truncation");
  end

endmodule
