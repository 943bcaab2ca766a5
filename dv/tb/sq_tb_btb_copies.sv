// Copy of the main BTB arrays, built from the writes at the SRAM wrappers and compared with the
// SRAM read data at every prediction lookup. It counts the writes that leave one partial tag in two
// valid ways of a set and the sets that hold such a pair, which the testbench reports at the end
// of the run. A run with any such write fails.
module sq_tb_btb_copies
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned Ways = Cfg.BtbWays,
    localparam int unsigned Banks = Cfg.PredBanks,
    localparam int unsigned BankBits = $clog2(Banks),
    localparam int unsigned Rows = Cfg.BtbSets / Banks,
    localparam int unsigned RowBits = $clog2(Rows)
) (
    input logic clk_i,
    input logic rst_ni,

    // Array pins, per bank and way
    input logic [Banks-1:0][Ways-1:0] req_i,
    input logic [Banks-1:0] we_i,
    input logic [Banks-1:0][RowBits-1:0] addr_i,
    input sq_btb_entry_t [Banks-1:0] wdata_i,
    input sq_btb_entry_t [Banks-1:0][Ways-1:0] rdata_i,

    // Prediction lookup in S1
    input logic resp_valid_i,
    input logic [BankBits-1:0] resp_bank_i
);

  sq_btb_entry_t shadow[Banks][Rows][Ways];
  bit duplicate[Banks][Rows];
  logic [RowBits-1:0] read_row[Banks];
  bit read_pending[Banks];

  function automatic bit entry_valid(sq_btb_entry_t entry);
    return entry.slots[0].valid || entry.slots[1].valid;
  endfunction

  function automatic bit set_has_copy(int unsigned bank, int unsigned row);
    for (int unsigned way = 0; way < Ways; way++) begin
      for (int unsigned other = way + 1; other < Ways; other++) begin
        if (entry_valid(
                shadow[bank][row][way]
            ) && entry_valid(
                shadow[bank][row][other]
            ) && shadow[bank][row][way].tag == shadow[bank][row][other].tag) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  initial begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      read_pending[bank] = 1'b0;
      for (int unsigned row = 0; row < Rows; row++) begin
        duplicate[bank][row] = 1'b0;
        for (int unsigned way = 0; way < Ways; way++) shadow[bank][row][way] = '0;
      end
    end
  end

  always @(posedge clk_i) begin
    // Lookup data against the copy, before the writes of this edge
    if (rst_ni && resp_valid_i && read_pending[resp_bank_i]) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        if (rdata_i[resp_bank_i][way] !== shadow[resp_bank_i][read_row[resp_bank_i]][way]) begin
          sq_tb_pkg::sq_tb_error($sformatf(
                                 "BTB copy: bank %0d row %0d way %0d reads %h, written %h",
                                 resp_bank_i,
                                 read_row[resp_bank_i],
                                 way,
                                 rdata_i[resp_bank_i][way],
                                 shadow[resp_bank_i][read_row[resp_bank_i]][way]
                                 ));
        end
      end
    end

    // Reads and writes of this edge
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      read_pending[bank] = 1'b0;
      if (req_i[bank] != '0 && !we_i[bank]) begin
        read_pending[bank] = 1'b1;
        read_row[bank] = addr_i[bank];
      end
      if (req_i[bank] != '0 && we_i[bank]) begin
        for (int unsigned way = 0; way < Ways; way++) begin
          if (req_i[bank][way]) shadow[bank][addr_i[bank]][way] = wdata_i[bank];
        end
        if (set_has_copy(bank, addr_i[bank]) != duplicate[bank][addr_i[bank]]) begin
          duplicate[bank][addr_i[bank]] = !duplicate[bank][addr_i[bank]];
          if (duplicate[bank][addr_i[bank]]) sq_tb_pred_pkg::btb_copy_sets++;
          else sq_tb_pred_pkg::btb_copy_sets--;
          if (duplicate[bank][addr_i[bank]]) sq_tb_pred_pkg::btb_copies_made++;
        end
      end
    end
  end

endmodule
