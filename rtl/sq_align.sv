// Aligner (F3).
// F3 holds one pre-decoded block: its halfwords and a mask of the instruction starts that are
// still to be delivered. Each cycle the first DecodeWidth starts are picked by their rank among
// the set bits, packed into lanes from lane 0 and expanded when compressed. The block leaves F3
// when its last instructions are taken, and the next block can enter in that same cycle.
module sq_align
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned Positions = Cfg.FetchBytes / 2 + 1,
    localparam int unsigned DecodeWidth = Cfg.DecodeWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Block from pre-decode
    input logic blk_valid_i,
    input sq_ftq_idx_t blk_idx_i,
    input logic [Positions-1:0][15:0] blk_half_i,
    input logic [Positions-1:0] blk_mask_i,
    input sq_exc_e blk_exc_i,
    output logic blk_ready_o,

    // Redirect broadcast and FTQ order
    input sq_redirect_t redirect_i,
    input sq_ftq_idx_t  ftq_head_i,

    // Instructions to the decoder
    output logic [DecodeWidth-1:0] inst_valid_o,
    output sq_inst_t [DecodeWidth-1:0] inst_o,
    input logic inst_ready_i
);

  localparam int unsigned CountBits = $clog2(Positions + 1);
  localparam int unsigned LastPos = Positions - 1;

  typedef logic [CountBits-1:0] count_t;

  function automatic count_t count_ones(input logic [Positions-1:0] bits);
    count_t count;
    count = '0;
    for (int unsigned x = 0; x < Positions; x++) count = count + count_t'(bits[x]);
    return count;
  endfunction

  // F3 block
  logic active_q;
  logic [Positions-1:0] mask_q;
  logic [Positions-1:0] mask_d;
  logic [Positions-1:0][15:0] half_q;
  sq_ftq_idx_t idx_q;
  sq_exc_e exc_q;

  // Rank of every pending start
  count_t [Positions-1:0] rank;
  count_t total;
  logic fits;

  always_comb begin
    for (int unsigned x = 0; x < Positions; x++) begin
      rank[x] = count_ones(mask_q & ((Positions'(1) << x) - 1'b1));
    end
    total = count_ones(mask_q);
  end

  assign fits = (total <= count_t'(DecodeWidth));
  assign blk_ready_o = active_q && ((mask_q == '0) || (inst_ready_i && fits));

  // Lane selection and packing
  logic [DecodeWidth-1:0][Positions-1:0] select;
  logic [DecodeWidth-1:0][31:0] lane_bits;
  logic [DecodeWidth-1:0] lane_compressed;
  sq_offset_t [DecodeWidth-1:0] lane_offset;
  logic [DecodeWidth-1:0][31:0] lane_expanded;
  logic [DecodeWidth-1:0] lane_illegal;

  always_comb begin
    logic [31:0] bits;
    for (int unsigned lane = 0; lane < DecodeWidth; lane++) begin
      lane_bits[lane] = '0;
      lane_compressed[lane] = 1'b0;
      lane_offset[lane] = '0;
      for (int unsigned x = 0; x < Positions; x++) begin
        select[lane][x] = mask_q[x] && (rank[x] == count_t'(lane));
        bits = (x < LastPos) ? {half_q[x+1], half_q[x]} : {16'b0, half_q[x]};
        if (select[lane][x]) begin
          lane_bits[lane] = lane_bits[lane] | bits;
          lane_compressed[lane] = lane_compressed[lane] | (bits[1:0] != 2'b11);
          lane_offset[lane] = lane_offset[lane] | (sq_offset_t'(x) - 1'b1);
        end
      end
    end
  end

  for (genvar lane = 0; lane < DecodeWidth; lane++) begin : gen_expand
    sq_rvc_expand u_rvc_expand (
        .insn_i   (lane_bits[lane][15:0]),
        .insn_o   (lane_expanded[lane]),
        .illegal_o(lane_illegal[lane])
    );
  end

  // Outputs; a faulting block carries one instruction with no bits
  always_comb begin
    for (int unsigned lane = 0; lane < DecodeWidth; lane++) begin
      inst_valid_o[lane] = (total > count_t'(lane));
      inst_o[lane] = '0;
      inst_o[lane].ftq_idx = idx_q;
      inst_o[lane].offset = lane_offset[lane];
      inst_o[lane].exc = exc_q;
      if (exc_q != SqExcNone) begin
        inst_o[lane].exc_upper = select[lane][0];
      end else if (lane_compressed[lane]) begin
        inst_o[lane].rvc = 1'b1;
        inst_o[lane].rvc_illegal = lane_illegal[lane];
        inst_o[lane].bits = lane_expanded[lane];
      end else begin
        inst_o[lane].bits = lane_bits[lane];
      end
    end
  end

  // Advance, kill and load
  always_comb begin
    sq_offset_t position_offset;

    position_offset = '0;
    mask_d = mask_q;
    if (inst_ready_i) begin
      for (int unsigned x = 0; x < Positions; x++) begin
        if (rank[x] < count_t'(DecodeWidth)) mask_d[x] = 1'b0;
      end
    end

    for (int unsigned x = 0; x < Positions; x++) begin
      position_offset = sq_offset_t'(x) - 1'b1;
      if (sq_squashes_inst(redirect_i, idx_q, position_offset, ftq_head_i, Cfg.FtqEntries))
        mask_d[x] = 1'b0;
    end

    if (blk_valid_i) mask_d = blk_mask_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      mask_q   <= '0;
    end else begin
      active_q <= 1'b1;
      mask_q   <= mask_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (blk_valid_i) begin
      half_q <= blk_half_i;
      idx_q  <= blk_idx_i;
      exc_q  <= blk_exc_i;
    end
  end

  // Fields not needed here

  // Assertions
  a_lanes_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (inst_valid_o & (inst_valid_o + 1'b1)) == '0)
  else $error("sq_align: instruction lanes are not packed from lane 0");

  a_hold_while_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_valid_o[0] && !inst_ready_i && !redirect_i.valid |=>
          $stable(
      inst_valid_o
  ) && $stable(
      inst_o
  ))
  else $error("sq_align: offered instructions changed without a transfer");

  a_load_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_valid_i |-> blk_ready_o)
  else $error("sq_align: block loaded while F3 was busy");

  a_fault_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mask_q != '0) && (exc_q != SqExcNone) |-> $onehot(
      mask_q
  ))
  else $error("sq_align: faulting block holds more than one instruction");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({inst_valid_o, blk_ready_o}))
  else $error("sq_align: unknown valid or ready");

  for (genvar lane = 0; lane < DecodeWidth; lane++) begin : gen_select_check
    a_select_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        select[lane]
    ) && (inst_valid_o[lane] == (select[lane] != '0)))
    else $error("sq_align: lane %0d select is not one-hot", lane);
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !blk_ready_o && (inst_valid_o == '0))
  else $error("sq_align: port active during reset");

endmodule
