// F4 decode stage. The aligner's row is registered here and every lane is decoded on its own.
// A lui/addi or auipc/jalr pair in adjacent lanes of one block is fused into one micro-op, and the
// surviving micro-ops are packed from lane 0. The row goes to the micro-op queue as a whole when
// the queue has room for it, so the queue's ready is the only stall.
module sq_decode
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned DecodeWidth = Cfg.DecodeWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // From the aligner
    input logic [DecodeWidth-1:0] inst_valid_i,
    input sq_inst_t [DecodeWidth-1:0] inst_i,
    output logic inst_ready_o,

    // Redirect and FTQ order
    input sq_redirect_t redirect_i,
    input sq_ftq_idx_t  ftq_head_i,

    // To the micro-op queue
    output logic [DecodeWidth-1:0] uop_valid_o,
    output sq_uop_t [DecodeWidth-1:0] uop_o,
    input logic uop_ready_i
);

  localparam int unsigned LaneBits = $clog2(DecodeWidth);
  localparam int unsigned LaneCountBits = $clog2(DecodeWidth + 1);
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpAuipc = 7'b0010111;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [19:0] UpperMin = 20'h80000;

  // Redirect kill, instruction granular
  logic [DecodeWidth-1:0] kill_held;
  logic [DecodeWidth-1:0] kill_incoming;

  function automatic logic kill_inst(input sq_ftq_idx_t ftq_idx, input sq_offset_t offset);
    return sq_squashes_inst(redirect_i, ftq_idx, offset, ftq_head_i, Cfg.FtqEntries);
  endfunction

  // F4 input register
  logic [DecodeWidth-1:0] f4_valid_q;
  sq_inst_t [DecodeWidth-1:0] f4_inst_q;
  logic live_q;
  logic accept_row;

  // Ready rises one cycle after reset ends, so no handshake depends on the reset net itself.
  // The assertions are gated by the same flop for the same reason.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign accept_row   = live_q && (!f4_valid_q[0] || uop_ready_i);
  assign inst_ready_o = accept_row;

  always_comb begin
    for (int lane = 0; lane < DecodeWidth; lane++) begin
      kill_held[lane] = kill_inst(f4_inst_q[lane].ftq_idx, f4_inst_q[lane].offset);
      kill_incoming[lane] = kill_inst(inst_i[lane].ftq_idx, inst_i[lane].offset);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f4_valid_q <= '0;
    end else if (accept_row) begin
      f4_valid_q <= inst_valid_i & ~kill_incoming;
    end else begin
      f4_valid_q <= f4_valid_q & ~kill_held;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < DecodeWidth; lane++) begin
      if (accept_row && inst_valid_i[lane]) f4_inst_q[lane] <= inst_i[lane];
    end
  end

  // Per-lane decode
  sq_uop_t [DecodeWidth-1:0] lane_uop;

  for (genvar lane = 0; lane < DecodeWidth; lane++) begin : g_lane
    sq_decode_lane u_lane (
        .inst_i(f4_inst_q[lane]),
        .uop_o (lane_uop[lane])
    );
  end

  // Fusion of adjacent lanes
  logic [DecodeWidth-1:0] fuse_first;
  logic [DecodeWidth-1:0] fuse_second;
  sq_uop_t [DecodeWidth-1:0] merged_uop;

  always_comb begin
    fuse_first = '0;
    for (int lane = 0; lane + 1 < DecodeWidth; lane++) begin
      logic [31:0] first_bits;
      logic [19:0] second_bits;
      logic [4:0] first_rd;
      logic second_negative;
      logic pair_clean;
      logic regs_chain;
      logic is_li;
      logic is_call;

      first_bits = f4_inst_q[lane].bits;
      second_bits = f4_inst_q[lane+1].bits[19:0];
      second_negative = f4_inst_q[lane+1].bits[31];
      first_rd = first_bits[11:7];
      pair_clean = f4_valid_q[lane] && f4_valid_q[lane+1] &&
          (f4_inst_q[lane].exc == SqExcNone) && (f4_inst_q[lane+1].exc == SqExcNone) &&
          !f4_inst_q[lane].rvc_illegal && !f4_inst_q[lane+1].rvc_illegal &&
          (f4_inst_q[lane].ftq_idx == f4_inst_q[lane+1].ftq_idx);
      regs_chain = (first_rd != 5'd0) && (second_bits[11:7] == first_rd) &&
          (second_bits[19:15] == first_rd) && (second_bits[14:12] == 3'b000);
      is_li = (first_bits[6:0] == OpLui) && (second_bits[6:0] == OpImm);
      is_call = (first_bits[6:0] == OpAuipc) && (second_bits[6:0] == OpJalr);

      // A pair whose 64-bit sum leaves the signed 32-bit range stays unfused, since imm cannot
      // carry it. That happens only for an upper part of 0x80000 with a negative low part.
      fuse_first[lane] = pair_clean && regs_chain && (is_li || is_call) &&
          !((first_bits[31:12] == UpperMin) && second_negative);
    end
  end

  assign fuse_second = {fuse_first[DecodeWidth-2:0], 1'b0};

  // The upper 20 bits take the low part's sign, so the add is a 20-bit decrement
  always_comb begin
    merged_uop = lane_uop;
    for (int lane = 0; lane + 1 < DecodeWidth; lane++) begin
      logic [19:0] upper;
      logic [11:0] lower;
      upper = f4_inst_q[lane].bits[31:12];
      lower = f4_inst_q[lane+1].bits[31:20];
      if (fuse_first[lane]) begin
        merged_uop[lane].cls = (f4_inst_q[lane].bits[6:0] == OpLui) ? SqUopFusedLi : SqUopFusedCall;
        merged_uop[lane].len_hw = lane_uop[lane].len_hw + lane_uop[lane+1].len_hw;
        merged_uop[lane].imm = {upper - {19'd0, lower[11]}, lower};
        merged_uop[lane].rd_valid = 1'b1;
        merged_uop[lane].rd_fp = 1'b0;
        merged_uop[lane].rs1_valid = 1'b0;
        merged_uop[lane].rs1_fp = 1'b0;
        merged_uop[lane].rs2_valid = 1'b0;
        merged_uop[lane].rs2_fp = 1'b0;
        merged_uop[lane].rs3_valid = 1'b0;
      end
    end
  end

  // Compaction: a kept lane moves down by the number of fused pairs below it. The row is not
  // masked by a redirect in the cycle it leaves, because the queue kills its own input.
  logic [DecodeWidth-1:0] keep;
  logic [DecodeWidth-1:0][LaneBits-1:0] position;

  assign keep = f4_valid_q & ~fuse_second;

  always_comb begin
    logic [LaneBits-1:0] count;
    count = '0;
    for (int lane = 0; lane < DecodeWidth; lane++) begin
      position[lane] = count;
      count = count + LaneBits'(keep[lane]);
    end
  end

  always_comb begin
    uop_valid_o = '0;
    uop_o = '0;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      for (int lane = slot; lane < DecodeWidth && lane <= 2 * slot; lane++) begin
        if (keep[lane] && (position[lane] == LaneBits'(slot))) begin
          uop_valid_o[slot] = 1'b1;
          uop_o[slot] = merged_uop[lane];
        end
      end
    end
  end

  // Assertions
  function automatic logic [LaneCountBits-1:0] count_ones(input logic [DecodeWidth-1:0] mask);
    logic [LaneCountBits-1:0] count;
    count = '0;
    for (int lane = 0; lane < DecodeWidth; lane++) count = count + LaneCountBits'(mask[lane]);
    return count;
  endfunction

  logic [LaneCountBits-1:0] row_count;
  logic [LaneCountBits-1:0] uop_count;
  logic [LaneCountBits-1:0] pair_count;
  logic [DecodeWidth-1:0] fused_pairs;
  logic output_held;

  assign row_count   = count_ones(f4_valid_q);
  assign uop_count   = count_ones(uop_valid_o);
  assign pair_count  = count_ones(fuse_first);
  assign fused_pairs = fuse_first & fuse_second;
  assign output_held = (uop_valid_o != '0) && !uop_ready_i && !redirect_i.valid;

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !live_q |-> !inst_ready_o && (uop_valid_o == '0))
  else $error("sq_decode: handshake active during reset");

  a_no_x :
  assert property (@(posedge clk_i) disable iff (!live_q) !$isunknown(
      {inst_ready_o, uop_valid_o, f4_valid_q}
  ))
  else $error("sq_decode: unknown valid or ready");

  a_input_packed :
  assert property (@(posedge clk_i) disable iff (!live_q)
      (inst_valid_i & (inst_valid_i + 1'b1)) == '0)
  else $error("sq_decode: aligner lanes are not packed");

  a_row_packed :
  assert property (@(posedge clk_i) disable iff (!live_q) (f4_valid_q & (f4_valid_q + 1'b1)) == '0)
  else $error("sq_decode: F4 lanes are not packed");

  a_output_packed :
  assert property (@(posedge clk_i) disable iff (!live_q)
      (uop_valid_o & (uop_valid_o + 1'b1)) == '0)
  else $error("sq_decode: micro-op lanes are not packed");

  a_pairs_disjoint :
  assert property (@(posedge clk_i) disable iff (!live_q) fused_pairs == '0)
  else $error("sq_decode: a lane is both halves of fused pairs");

  a_output_count :
  assert property (@(posedge clk_i) disable iff (!live_q) uop_count == row_count - pair_count)
  else $error("sq_decode: micro-op count differs from lanes minus fused pairs");

  a_row_held :
  assert property (@(posedge clk_i) disable iff (!live_q) output_held |=> $stable(
      {uop_valid_o, uop_o}
  ))
  else $error("sq_decode: row changed while the queue was full");

endmodule
