// Tree cell retries in flight

module ibs_tree_cell_flight #(
    parameter int unsigned CH_W = 4,
    parameter int unsigned SRC_LAT = 1,
    localparam int unsigned FLIGHT_W = $clog2(SRC_LAT + 3)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,

    // Fill sweep
    input logic            sweep_go,
    input logic            sweeping,
    input logic [CH_W-1:0] sweep_chan,

    // Admitted item and the items between read and compare, each {valid, retry, chan}
    input logic [SRC_LAT-1:0][CH_W+1:0] pipe,
    input logic [   CH_W+1:0]           item,

    // Channels of the decision and of the wake, now and a cycle ahead
    input logic [CH_W-1:0] c1_chan,
    input logic [CH_W-1:0] c2_chan,
    input logic [CH_W-1:0] wake_chan,
    input logic [CH_W-1:0] wake_next_chan,

    // Retries on their way for both channels
    output logic [FLIGHT_W-1:0] behind,
    output logic [FLIGHT_W-1:0] wake_flight,
    output logic                sweep_c2,
    output logic                sweep_wake
);

  function automatic logic retry_for(logic [CH_W+1:0] stage, logic [CH_W-1:0] chan);
    return stage[CH_W+1] && stage[CH_W] && stage[CH_W-1:0] == chan;
  endfunction

  // Count a cycle ahead the retries behind the next decision and those in flight for the next
  // woken channel. A retry taken from a queue in the current cycle needs no count, because its
  // channel still reads as queued.
  logic [FLIGHT_W-1:0] behind_next;
  logic [FLIGHT_W-1:0] wake_flight_next;

  always_comb begin
    behind_next = FLIGHT_W'(retry_for(item, c1_chan));
    wake_flight_next = FLIGHT_W'(retry_for(item, wake_next_chan));
    for (int unsigned s = 0; s < SRC_LAT; s++) begin
      if (s + 1 < SRC_LAT) begin
        behind_next = behind_next + FLIGHT_W'(retry_for(pipe[s], c1_chan));
      end
      wake_flight_next = wake_flight_next + FLIGHT_W'(retry_for(pipe[s], wake_next_chan));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      behind <= '0;
      wake_flight <= '0;
    end else begin
      behind <= behind_next;
      wake_flight <= wake_flight_next;
    end
  end

  // The fill sweep will still visit every channel from its current one on, and every channel
  // from the job start until it begins, which counts as one retry on its way
  logic sweep_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sweep_wait <= 1'b0;
    end else if (start) begin
      sweep_wait <= 1'b1;
    end else if (sweep_go) begin
      sweep_wait <= 1'b0;
    end
  end

  assign sweep_c2   = sweep_wait || sweeping && c2_chan >= sweep_chan;
  assign sweep_wake = sweep_wait || sweeping && wake_chan >= sweep_chan;

endmodule
