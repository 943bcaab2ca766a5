// Stand-in array contents, knobs and the reference prediction of the BPU testbench
package tb_bpu_pkg;
  import sq_pkg::*;

  // Array contents, keyed by packet base
  sq_btb_entry_t btb_table[sq_vaddr_t];
  logic [MaxFetchHalfwords-1:0] bim_p[sq_vaddr_t];
  logic [MaxFetchHalfwords-1:0] bim_h[sq_vaddr_t];

  // Knobs, changed on the falling edge only
  bit btb_busy_knob;
  bit bim_busy_knob;
  bit btb_refuse_knob;
  bit bim_refuse_knob;
  bit btb_drop_knob;
  bit bim_drop_knob;

  // Updates seen by the stand-ins
  int unsigned btb_updates;
  int unsigned bim_updates;

  function automatic sq_vaddr_t packet_base(input sq_vaddr_t pc, input int unsigned fetch_bytes);
    return pc & ~sq_vaddr_t'(fetch_bytes - 1);
  endfunction

  function automatic logic [1:0] way_of(input sq_vaddr_t base, input int unsigned fetch_bytes);
    return 2'((base / fetch_bytes) % 4);
  endfunction

  function automatic sq_btb_slot_t make_slot(input sq_vaddr_t base, input int unsigned offset,
                                             input sq_cfi_e kind, input sq_vaddr_t target);
    sq_btb_slot_t slot;
    slot.valid  = 1'b1;
    slot.offset = sq_hw_t'(offset);
    slot.kind   = kind;
    slot.target = sq_target_compress(base, target);
    return slot;
  endfunction

  // Final prediction as the plan states it, walking the slots in order
  function automatic void ref_predict(input sq_vaddr_t pc, input int unsigned fetch_bytes,
                                      input bit btb_ok, input bit bim_ok, output sq_pred_t pred,
                                      output sq_vaddr_t next_pc, output logic hit,
                                      output logic [1:0] way, output sq_bim_meta_t bim_meta);
    int unsigned halfwords;
    int unsigned start;
    int unsigned count;
    sq_vaddr_t base;
    sq_btb_entry_t entry;
    logic [MaxFetchHalfwords-1:0] p;
    logic [MaxFetchHalfwords-1:0] h;

    halfwords = fetch_bytes / 2;
    base = packet_base(pc, fetch_bytes);
    start = int'((pc - base) / 2);
    pred = '0;
    pred.end_offset = sq_hw_t'(halfwords - 1);
    next_pc = '0;
    hit = btb_ok && btb_table.exists(base);
    way = hit ? way_of(base, fetch_bytes) : 2'b00;
    p = (bim_ok && bim_p.exists(base)) ? bim_p[base] : '0;
    h = (bim_ok && bim_h.exists(base)) ? bim_h[base] : '0;
    count = 0;
    if (hit) begin
      entry = btb_table[base];
      for (int s = 0; s < 2; s++) begin
        if (!entry.slots[s].valid || entry.slots[s].kind == SqCfiNone) continue;
        if (entry.slots[s].offset < start || entry.slots[s].offset >= halfwords) continue;
        pred.slots[count] = '{
            valid: 1'b1,
            offset: entry.slots[s].offset,
            kind: entry.slots[s].kind
        };
        count++;
        if (entry.slots[s].kind != SqCfiBranch || p[entry.slots[s].offset]) begin
          pred.taken = 1'b1;
          pred.end_offset = entry.slots[s].offset;
          next_pc = sq_target_expand(pc, entry.slots[s].target);
          break;
        end
        if (s == 1 && entry.cut) pred.end_offset = entry.slots[s].offset;
      end
    end
    if (!pred.taken) next_pc = base + 2 * (sq_vaddr_t'(pred.end_offset) + 1);
    bim_meta = '0;
    for (int s = 0; s < 2; s++) begin
      bim_meta.valid[s] = bim_ok && pred.slots[s].valid;
      bim_meta.p[s] = bim_meta.valid[s] && p[pred.slots[s].offset];
      bim_meta.h[s] = bim_meta.valid[s] && h[pred.slots[s].offset];
    end
  endfunction

endpackage
