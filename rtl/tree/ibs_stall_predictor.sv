// Boundary stall predictor

module ibs_stall_predictor #(
    parameter int unsigned CH_W = 7,
    parameter int unsigned WINDOW = 8,
    parameter int unsigned COVER = 2,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned CREDITS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Requests from the deep side
    input  logic            in_valid,
    input  logic [CH_W-1:0] in_chan,
    output logic            in_take,

    // Requests into the shallow side, and the channel of the next one a cycle ahead
    output logic            out_valid,
    output logic [CH_W-1:0] out_chan,
    output logic [CH_W-1:0] out_next_chan,
    input  logic            out_take,

    output logic hold
);

  localparam int unsigned CRED_W = $clog2(CREDITS + 1);
  localparam int unsigned HIT_W = $clog2(WINDOW + 1);
  localparam int unsigned CAND = DEPTH + 1;
  localparam int unsigned SEL_W = $clog2(CAND);

  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] chan;
  } slot_t;

  slot_t window[WINDOW];
  slot_t queue[DEPTH];
  slot_t cand[CAND];
  logic [CAND-1:0] cand_ok;
  logic [CRED_W-1:0] credits;
  logic [SEL_W-1:0] pick;
  logic found;
  logic release_now;
  logic from_queue;

  // Queue entries oldest first, then the new request
  always_comb begin
    for (int unsigned x = 0; x < DEPTH; x++) begin
      cand[x] = queue[x];
    end
    cand[DEPTH] = '{valid: in_valid, chan: in_chan};
  end

  // Clear a candidate whose channel has fewer than COVER releases in the window
  always_comb begin
    for (int unsigned x = 0; x < CAND; x++) begin
      logic [HIT_W-1:0] hits;
      hits = '0;
      for (int unsigned w = 0; w < WINDOW; w++) begin
        hits = hits + HIT_W'(window[w].valid && window[w].chan == cand[x].chan);
      end
      cand_ok[x] = cand[x].valid && hits < HIT_W'(COVER);
    end
  end

  // Pick the oldest clear candidate
  always_comb begin
    found = 1'b0;
    pick  = '0;
    for (int x = CAND - 1; x >= 0; x--) begin
      if (cand_ok[x]) begin
        found = 1'b1;
        pick  = SEL_W'(x);
      end
    end
  end

  assign release_now = found && credits != '0;
  assign from_queue = release_now && pick != SEL_W'(DEPTH);
  assign hold = (queue[0].valid || in_valid) && credits != '0 && !release_now;
  assign in_take = release_now;
  assign out_next_chan = cand[pick].chan;

  // Send the released request from a register, so that the window compare ends here and not
  // in the admission and store reads of the cell below. Every release is a cycle later, so the
  // window still spans the same round trip.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= release_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_chan <= '0;
    end else begin
      out_chan <= out_next_chan;
    end
  end

  // Close the gap of a released entry and append the new request
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned x = 0; x < DEPTH; x++) begin
        queue[x] <= '0;
      end
    end else begin
      logic appended;
      appended = !in_valid || (release_now && !from_queue);
      for (int unsigned x = 0; x < DEPTH; x++) begin
        slot_t kept;
        kept = from_queue && SEL_W'(x) >= pick ? (x + 1 < DEPTH ? queue[x+1] : '0) : queue[x];
        if (!kept.valid && !appended) begin
          kept = '{valid: 1'b1, chan: in_chan};
          appended = 1'b1;
        end
        queue[x] <= kept;
      end
    end
  end

  // Slide the window and track credits of the cell below
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned x = 0; x < WINDOW; x++) begin
        window[x] <= '0;
      end
      credits <= CRED_W'(CREDITS);
    end else begin
      window[0] <= '{valid: release_now, chan: out_next_chan};
      for (int unsigned x = 1; x < WINDOW; x++) begin
        window[x] <= window[x-1];
      end
      credits <= credits - CRED_W'(release_now) + CRED_W'(out_take);
    end
  end

endmodule
