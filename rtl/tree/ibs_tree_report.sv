// Merge tree fault report

module ibs_tree_report #(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,

    // Faults of every level
    input ibs_pkg::err_t [              LEVELS:1]             cell_err,
    input logic          [              LEVELS:1]             cell_table_bad,
    input logic          [              LEVELS:1][LEVELS-1:0] cell_table_chan,
    input logic          [              LEVELS:1]             store_table_bad,
    input logic          [              LEVELS:1][LEVELS-1:0] store_table_chan,
    input logic                                               leaf_table_bad,
    input logic          [            LEVELS-1:0]             leaf_table_run,
    input logic          [ibs_pkg::RUN_LEN_W-1:0]             leaf_offset,

    // Events of every level
    input logic [LEVELS:1] evt_defer,
    input logic [LEVELS:1] evt_parity,
    input logic [LEVELS:1] evt_corr,
    input logic [LEVELS:1] evt_uncorr,
    input logic            pred_hold,

    output logic          out_bad,
    output ibs_pkg::err_t err,
    output ibs_pkg::evt_t evt
);

  import ibs_pkg::*;

  // Mark every entry from the first parity or key fault on. The cells push a failed entry on with
  // fresh parity, and a key slot that fails its check shares its code word with the payload tag,
  // so the damaged tag must not reach a payload read or a line return.
  logic fault_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      fault_seen <= 1'b0;
    end else if (|evt_parity || |evt_uncorr) begin
      fault_seen <= 1'b1;
    end
  end

  assign out_bad = fault_seen || |evt_parity || |evt_uncorr;

  // Report one fault per cycle, the leaf first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err <= '0;
      evt <= '0;
    end else begin
      err <= '0;
      for (int k = LEVELS - 1; k >= 1; k--) begin
        if (cell_err[k].valid) begin
          err <= cell_err[k];
        end
      end
      for (int k = 1; k <= LEVELS; k++) begin
        if (cell_table_bad[k] || store_table_bad[k]) begin
          err.valid <= 1'b1;
          err.unit <= UNIT_TREE;
          err.code <= ERR_TREE_TABLE;
          err.run <= 32'(cell_table_bad[k] ? cell_table_chan[k] : store_table_chan[k]);
          err.offset <= 32'(k);
        end
      end
      if (cell_err[LEVELS].valid) begin
        err <= cell_err[LEVELS];
        err.offset <= 32'(leaf_offset);
      end
      if (leaf_table_bad) begin
        err.valid <= 1'b1;
        err.unit <= UNIT_TREE;
        err.code <= ERR_TREE_TABLE;
        err.run <= 32'(leaf_table_run);
        err.offset <= 32'(LEVELS);
      end
      evt <= '0;
      evt.ecc_key_corr <= |evt_corr;
      evt.ecc_key_uncorr <= |evt_uncorr;
      evt.tree_parity <= |evt_parity;
      evt.tree_table <= leaf_table_bad || |cell_table_bad || |store_table_bad;
      evt.tree_defer <= |evt_defer;
      evt.pred_hold <= pred_hold;
    end
  end

endmodule
