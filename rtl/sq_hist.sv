// Speculative global history.
// The outcome bits of the predicted path go into a circular buffer, and every TAGE table keeps
// three folds of its newest bits, updated from the incoming bits and the bits that leave its
// window. A restore loads a block's checkpoint (pointer and folds) and adds the block's corrected
// bits, and the S0 block of the same cycle adds its own bits on top of that. A cancelled cycle
// shows the history as it stands and keeps it.
module sq_hist
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,

    output sq_hist_cp_t cur_o,

    input logic          s0_fire_i,
    input sq_hist_bits_t s0_bits_i,

    input logic          restore_i,
    input sq_hist_cp_t   restore_cp_i,
    input sq_hist_bits_t restore_bits_i,
    input logic          cancel_i
);

  localparam int unsigned Tables = Cfg.TageTables;
  localparam int unsigned HistBits = Cfg.GhistBits;
  localparam int unsigned PtrBits = $clog2(HistBits);
  localparam int unsigned IdxBits = $clog2(Cfg.TageRows);
  localparam int unsigned Tag0Bits = TageTagBits;
  localparam int unsigned Tag1Bits = TageTagBits - 1;
  localparam int unsigned WindowBits = 4;

  typedef logic [PtrBits-1:0] ptr_t;

  // One history bit into a fold of Width bits: rotate left, add the new bit at 0 and take the
  // leaving bit out at L mod Width
  function automatic logic [TageTagBits-1:0] fold_step(
      input logic [TageTagBits-1:0] fold, input int unsigned width, input logic [3:0] shift,
      input logic new_bit, input logic old_bit);
    logic [TageTagBits-1:0] result;
    result = '0;
    for (int unsigned i = 0; i < width; i++) result[i] = fold[(i+width-1)%width];
    result[0] = result[0] ^ new_bit;
    result[shift] = result[shift] ^ old_bit;
    return result;
  endfunction

  // State
  sq_hist_cp_t state_q;
  sq_hist_cp_t state_d;
  logic [HistBits-1:0] buffer_q;
  logic [HistBits-1:0] buffer_d;

  // Restore base
  sq_hist_cp_t base;
  sq_hist_bits_t first_bits;
  sq_hist_bits_t second_bits;
  ptr_t base_ptr;
  ptr_t cur_ptr;
  ptr_t next_ptr;

  assign base = restore_i ? restore_cp_i : state_q;
  assign first_bits = restore_i ? restore_bits_i : '0;
  assign second_bits = s0_bits_i;
  assign base_ptr = ptr_t'(base.ptr);
  assign cur_ptr = base_ptr + ptr_t'(first_bits.count);
  assign next_ptr = cur_ptr + ptr_t'(second_bits.count);

  // Folds of every table: the restored bits first, then the S0 bits
  sq_hist_cp_t held;
  sq_hist_cp_t cur;
  sq_hist_cp_t next;

  always_comb begin
    held = '0;
    cur = '0;
    next = '0;
    held.ptr = GhistPtrBits'(ptr_t'(state_q.ptr));
    cur.ptr = GhistPtrBits'(cur_ptr);
    next.ptr = GhistPtrBits'(next_ptr);
    for (int unsigned t = 0; t < Tables; t++) begin
      int unsigned length;
      ptr_t window_ptr;
      logic [WindowBits-1:0] window;
      logic [1:0] second_old;
      logic [TageTagBits-1:0] idx_fold;
      logic [TageTagBits-1:0] tag0_fold;
      logic [TageTagBits-1:0] tag1_fold;

      held.idx[t]  = MaxTageIdxBits'(state_q.idx[t][IdxBits-1:0]);
      held.tag0[t] = state_q.tag0[t];
      held.tag1[t] = state_q.tag1[t];

      // Bits that leave the window, oldest first, from the restore base on
      length = int'(Cfg.TageHist[t]);
      window_ptr = base_ptr - ptr_t'(length);
      for (int unsigned j = 0; j < WindowBits; j++)
      window[j] = buffer_q[ptr_t'(window_ptr+ptr_t'(j))];

      idx_fold  = TageTagBits'(base.idx[t]);
      tag0_fold = TageTagBits'(base.tag0[t]);
      tag1_fold = TageTagBits'(base.tag1[t]);
      for (int unsigned k = 0; k < 2; k++) begin
        if (k < first_bits.count) begin
          idx_fold =
              fold_step(idx_fold, IdxBits, 4'(length % IdxBits), first_bits.bits[k], window[k]);
          tag0_fold =
              fold_step(tag0_fold, Tag0Bits, 4'(length % Tag0Bits), first_bits.bits[k], window[k]);
          tag1_fold =
              fold_step(tag1_fold, Tag1Bits, 4'(length % Tag1Bits), first_bits.bits[k], window[k]);
        end
      end
      cur.idx[t]  = MaxTageIdxBits'(idx_fold[IdxBits-1:0]);
      cur.tag0[t] = Tag0Bits'(tag0_fold);
      cur.tag1[t] = Tag1Bits'(tag1_fold);

      // The S0 bits meet the leaving bits after those of the restore
      unique case (first_bits.count)
        2'd0: second_old = window[1:0];
        2'd1: second_old = window[2:1];
        default: second_old = window[3:2];
      endcase
      for (int unsigned k = 0; k < 2; k++) begin
        if (k < second_bits.count) begin
          idx_fold = fold_step(idx_fold, IdxBits, 4'(length % IdxBits), second_bits.bits[k],
                               second_old[k]);
          tag0_fold = fold_step(tag0_fold, Tag0Bits, 4'(length % Tag0Bits), second_bits.bits[k],
                                second_old[k]);
          tag1_fold = fold_step(tag1_fold, Tag1Bits, 4'(length % Tag1Bits), second_bits.bits[k],
                                second_old[k]);
        end
      end
      next.idx[t]  = MaxTageIdxBits'(idx_fold[IdxBits-1:0]);
      next.tag0[t] = Tag0Bits'(tag0_fold);
      next.tag1[t] = Tag1Bits'(tag1_fold);
    end
  end

  // The S0 fire and the cancel arrive late, so they only pick among the finished results
  assign cur_o   = cancel_i ? held : cur;
  assign state_d = cancel_i ? held : (s0_fire_i ? next : cur);

  // Buffer writes: up to four bits in a row from the restore base pointer
  logic [HistBits-1:0] base_onehot;
  logic [WindowBits-1:0] write_bits;
  logic [2:0] write_count;
  logic [HistBits-1:0] buffer_fired;
  logic [HistBits-1:0] buffer_idle;

  assign base_onehot = HistBits'(1) << base_ptr;
  assign write_count = 3'(first_bits.count) + 3'(second_bits.count);

  always_comb begin
    unique case (first_bits.count)
      2'd0: write_bits = {2'b00, second_bits.bits};
      2'd1: write_bits = {1'b0, second_bits.bits, first_bits.bits[0]};
      default: write_bits = {second_bits.bits, first_bits.bits};
    endcase
  end

  always_comb begin
    buffer_fired = buffer_q;
    buffer_idle  = buffer_q;
    for (int unsigned p = 0; p < HistBits; p++) begin
      for (int unsigned j = 0; j < WindowBits; j++) begin
        if (base_onehot[(p+HistBits-j)%HistBits]) begin
          if (j < write_count) buffer_fired[p] = write_bits[j];
          if (j < first_bits.count) buffer_idle[p] = write_bits[j];
        end
      end
    end
  end

  assign buffer_d = cancel_i ? buffer_q : (s0_fire_i ? buffer_fired : buffer_idle);

  // The history after reset is all zeros, buffer included, because the first folds read it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= '0;
      buffer_q <= '0;
    end else begin
      state_q  <= state_d;
      buffer_q <= buffer_d;
    end
  end

  // Assertions
  for (genvar t = 0; t < Tables; t++) begin : g_length_check
    // A cycle adds up to four bits, and their leaving bits must all have been written before it
    if (int'(Cfg.TageHist[t]) < WindowBits) begin : g_too_short
      $error(
          "sq_hist: table %0d has %0d history bits, fewer than the %0d a cycle can add",
          t,
          Cfg.TageHist[t],
          WindowBits
      );
    end
  end

  a_bit_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!s0_fire_i || s0_bits_i.count <= 2'd2) && (!restore_i || restore_bits_i.count <= 2'd2))
  else $error("sq_hist: more than two bits in one block");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({s0_fire_i, restore_i, cancel_i}))
  else $error("sq_hist: unknown control input");

  a_restore_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_i |-> 32'(restore_cp_i.ptr) < HistBits)
  else $error("sq_hist: restored pointer beyond the buffer");

  a_unused_folds_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(state_q.ptr) < HistBits && (Tables == MaxTageTables ||
      (state_q.idx >> (Tables * MaxTageIdxBits)) == '0))
  else $error("sq_hist: unused checkpoint fields are not zero");

endmodule
