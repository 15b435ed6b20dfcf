// Tree cell channel tables

module ibs_tree_cell_table #(
    parameter int unsigned CH_W = 4,
    parameter int unsigned OWED_W = 4,
    parameter int unsigned OWED_INIT = 8,
    parameter int unsigned TABLE_MAX = 256,
    parameter int unsigned WAKE_COPIES = 1,
    localparam int unsigned NCH = 2 ** CH_W
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    input  logic start,
    output logic clearing,

    // Channel in the decision stage, and its address a cycle ahead
    input  logic [  CH_W-1:0] next_chan,
    input  logic [  CH_W-1:0] chan,
    output logic [OWED_W-1:0] owed,
    output logic              queued,
    output logic              exh_a,
    output logic              exh_b,
    output logic              requeue_tag,

    // Decision write back
    input logic              write,
    input logic [OWED_W-1:0] owed_new,
    input logic              exh_a_new,
    input logic              exh_b_new,
    input logic              end_set,
    input logic              requeue,

    // Incoming request, its address a cycle ahead, and whether it is past the tile end
    input  logic [CH_W-1:0] req_next_chan,
    input  logic            req_valid,
    input  logic [CH_W-1:0] req_chan,
    output logic            req_ended,

    // Request recorded as owed at admission
    input logic            skip_valid,
    input logic [CH_W-1:0] skip_chan,

    // Woken channel, and its address a cycle ahead
    input  logic [WAKE_COPIES-1:0][CH_W-1:0] wake_next_chan,
    input  logic                             wake_valid,
    input  logic [       CH_W-1:0]           wake_chan,
    output logic [     OWED_W-1:0]           wake_owed,
    output logic                             wake_queued,
    output logic                             wake_exh_a,
    output logic                             wake_exh_b,
    output logic                             wake_tag,
    input  logic                             wake_enq,

    // Retry taken from a queue, with the tag it was queued with
    input logic            deq,
    input logic [CH_W-1:0] deq_chan,
    input logic            deq_tag,

    // Table word that failed parity
    output logic            table_bad,
    output logic [CH_W-1:0] table_chan
);

  localparam bit TABLE_RAM = NCH > TABLE_MAX;

  if (!TABLE_RAM) begin : g_flop
    logic [OWED_W-1:0] owed_q[NCH];
    logic queued_q[NCH];
    logic exh_a_q[NCH];
    logic exh_b_q[NCH];
    logic ended_q[NCH];

    assign owed = owed_q[chan];
    assign queued = queued_q[chan];
    assign exh_a = exh_a_q[chan];
    assign exh_b = exh_b_q[chan];
    assign wake_owed = owed_q[wake_chan];
    assign wake_queued = queued_q[wake_chan];
    assign wake_exh_a = exh_a_q[wake_chan];
    assign wake_exh_b = exh_b_q[wake_chan];
    assign requeue_tag = 1'b0;
    assign wake_tag = 1'b0;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        for (int unsigned c = 0; c < NCH; c++) begin
          owed_q[c]   <= '0;
          queued_q[c] <= 1'b0;
          exh_a_q[c]  <= 1'b0;
          exh_b_q[c]  <= 1'b0;
          ended_q[c]  <= 1'b0;
        end
      end else if (start) begin
        for (int unsigned c = 0; c < NCH; c++) begin
          owed_q[c] <= OWED_W'(OWED_INIT);
        end
      end else begin
        if (skip_valid) begin
          owed_q[skip_chan] <= owed_q[skip_chan] + 1'b1;
        end
        if (write) begin
          owed_q[chan]  <= owed_new + OWED_W'(skip_valid && skip_chan == chan);
          exh_a_q[chan] <= exh_a_new;
          exh_b_q[chan] <= exh_b_new;
        end
        if (write && end_set) begin
          ended_q[chan] <= 1'b1;
        end
        if (wake_valid) begin
          ended_q[wake_chan] <= 1'b0;
        end
        if (deq) begin
          queued_q[deq_chan] <= 1'b0;
        end
        if (requeue) begin
          queued_q[chan] <= 1'b1;
        end
        if (wake_enq) begin
          queued_q[wake_chan] <= 1'b1;
        end
      end
    end

    // Read the mark of the next request a cycle ahead, with the writes of this cycle, so that
    // the table mux stays off the admission path
    logic req_ended_q;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        req_ended_q <= 1'b0;
      end else if (start) begin
        req_ended_q <= ended_q[req_next_chan];
      end else begin
        req_ended_q <= !(wake_valid && wake_chan == req_next_chan)
            && (ended_q[req_next_chan] || write && end_set && chan == req_next_chan);
      end
    end

    assign req_ended  = req_ended_q;

    assign clearing   = 1'b0;
    assign table_bad  = 1'b0;
    assign table_chan = '0;

    logic unused_flop;
    assign unused_flop = ^{next_chan, wake_next_chan, deq_tag, req_chan, req_valid};
  end else begin : g_ram
    localparam int unsigned PORTS = 3;
    localparam int unsigned PORT_CELL = 0;
    localparam int unsigned PORT_WAKE = 1;
    localparam int unsigned PORT_SIDE = 2;

    // Give each table its own copy of the wake channel, when there are copies. The first goes to
    // the logic of the cell.
    localparam int unsigned WAKE_CELL = WAKE_COPIES > 1 ? 1 : 0;
    localparam int unsigned WAKE_WOKEN = WAKE_COPIES > 2 ? 2 : 0;
    localparam int unsigned WAKE_TAKEN = WAKE_COPIES > 3 ? 3 : 0;
    localparam int unsigned WAKE_SKIPPED = WAKE_COPIES > 4 ? 4 : 0;

    // Owed counts are kept relative to their job-start value, so a swept word starts the job
    typedef struct packed {
      logic [OWED_W-1:0] owed_rel;
      logic exh_a;
      logic exh_b;
      logic requeued;
      logic ended;
    } cell_word_t;

    // A channel is queued while its three toggles, one per writer, differ in parity.
    // It is past its tile end while the decision's and the wake's toggles differ.
    logic [4:0] part_clearing;
    cell_word_t cell_wdata;
    cell_word_t [PORTS-1:0] cell_rdata;
    logic [1:0] woken_rdata;
    logic [1:0] taken_rdata;
    logic [1:0] awake_rdata;
    logic [PORTS-1:0][OWED_W-1:0] skipped_rdata;
    logic [PORTS-1:0] cell_bad;
    logic [1:0] woken_bad;
    logic [1:0] taken_bad;
    logic [1:0] awake_bad;
    logic [1:0][CH_W-1:0] awake_raddr;
    logic [PORTS-1:0] skipped_bad;
    logic [PORTS-1:0][CH_W-1:0] port_raddr;
    logic [1:0][CH_W-1:0] woken_raddr;
    logic [1:0][CH_W-1:0] taken_raddr;
    logic [PORTS-1:0][CH_W-1:0] skip_raddr;

    assign port_raddr[PORT_CELL] = next_chan;
    assign port_raddr[PORT_WAKE] = wake_next_chan[WAKE_CELL];
    assign port_raddr[PORT_SIDE] = req_next_chan;
    assign woken_raddr[PORT_CELL] = next_chan;
    assign woken_raddr[PORT_WAKE] = wake_next_chan[WAKE_WOKEN];
    assign taken_raddr[PORT_CELL] = next_chan;
    assign taken_raddr[PORT_WAKE] = wake_next_chan[WAKE_TAKEN];
    assign awake_raddr[0] = next_chan;
    assign awake_raddr[1] = req_next_chan;
    assign skip_raddr[PORT_CELL] = next_chan;
    assign skip_raddr[PORT_WAKE] = wake_next_chan[WAKE_SKIPPED];
    assign skip_raddr[PORT_SIDE] = skip_chan;

    // Record a skipped request a cycle after its admission, once its count is read
    logic rec_valid;
    logic [CH_W-1:0] rec_chan;
    logic rec_cell;
    logic rec_wake;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        rec_valid <= 1'b0;
        rec_chan  <= '0;
      end else begin
        rec_valid <= skip_valid;
        rec_chan  <= skip_chan;
      end
    end

    assign rec_cell = rec_valid && rec_chan == chan;
    assign rec_wake = rec_valid && rec_chan == wake_chan;

    ibs_tree_table #(
        .WIDTH($bits(cell_word_t)),
        .DEPTH(NCH),
        .PORTS(PORTS),
        .REG_WRITE(1'b1)
    ) u_cell (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .clearing(part_clearing[0]),
        .we      (write),
        .waddr   (chan),
        .wdata   (cell_wdata),
        .re      ('1),
        .raddr   (port_raddr),
        .rdata   (cell_rdata),
        .rbad    (cell_bad)
    );

    ibs_tree_table #(
        .WIDTH(1),
        .DEPTH(NCH),
        .PORTS(2),
        .REG_WRITE(1'b1)
    ) u_woken (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .clearing(part_clearing[1]),
        .we      (wake_enq),
        .waddr   (wake_chan),
        .wdata   (!woken_rdata[PORT_WAKE]),
        .re      ('1),
        .raddr   (woken_raddr),
        .rdata   (woken_rdata),
        .rbad    (woken_bad)
    );

    ibs_tree_table #(
        .WIDTH(1),
        .DEPTH(NCH),
        .PORTS(2),
        .REG_WRITE(1'b1)
    ) u_taken (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .clearing(part_clearing[2]),
        .we      (deq),
        .waddr   (deq_chan),
        .wdata   (deq_tag),
        .re      ('1),
        .raddr   (taken_raddr),
        .rdata   (taken_rdata),
        .rbad    (taken_bad)
    );

    ibs_tree_table #(
        .WIDTH(1),
        .DEPTH(NCH),
        .PORTS(2),
        .REG_WRITE(1'b1)
    ) u_awake (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .clearing(part_clearing[3]),
        .we      (wake_valid),
        .waddr   (wake_chan),
        .wdata   (cell_rdata[PORT_WAKE].ended),
        .re      ('1),
        .raddr   (awake_raddr),
        .rdata   (awake_rdata),
        .rbad    (awake_bad)
    );

    ibs_tree_table #(
        .WIDTH(OWED_W),
        .DEPTH(NCH),
        .PORTS(PORTS),
        .REG_WRITE(1'b1)
    ) u_skipped (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .clearing(part_clearing[4]),
        .we      (rec_valid),
        .waddr   (rec_chan),
        .wdata   (skipped_rdata[PORT_SIDE] + 1'b1),
        .re      ('1),
        .raddr   (skip_raddr),
        .rdata   (skipped_rdata),
        .rbad    (skipped_bad)
    );

    assign clearing = |part_clearing;

    // Decision stage view, counting a record written in this cycle
    logic [OWED_W-1:0] cell_skipped;

    assign cell_skipped = skipped_rdata[PORT_CELL] + OWED_W'(rec_cell);
    assign owed = (cell_rdata[PORT_CELL].owed_rel ^ OWED_W'(OWED_INIT)) + cell_skipped;
    assign exh_a = cell_rdata[PORT_CELL].exh_a;
    assign exh_b = cell_rdata[PORT_CELL].exh_b;
    assign queued = cell_rdata[PORT_CELL].requeued ^ woken_rdata[PORT_CELL]
        ^ taken_rdata[PORT_CELL];

    // The dequeue writes back the toggle that makes the channel unqueued again
    assign requeue_tag = !taken_rdata[PORT_CELL];
    assign wake_tag = !taken_rdata[PORT_WAKE];

    always_comb begin
      cell_wdata.owed_rel = (owed_new - cell_skipped) ^ OWED_W'(OWED_INIT);
      cell_wdata.exh_a = exh_a_new;
      cell_wdata.exh_b = exh_b_new;
      cell_wdata.requeued = cell_rdata[PORT_CELL].requeued ^ requeue;
      cell_wdata.ended = end_set ? !awake_rdata[0] : cell_rdata[PORT_CELL].ended;
    end

    // Wake view
    assign wake_owed = (cell_rdata[PORT_WAKE].owed_rel ^ OWED_W'(OWED_INIT))
        + skipped_rdata[PORT_WAKE] + OWED_W'(rec_wake);
    assign wake_exh_a = cell_rdata[PORT_WAKE].exh_a;
    assign wake_exh_b = cell_rdata[PORT_WAKE].exh_b;
    assign wake_queued = cell_rdata[PORT_WAKE].requeued ^ woken_rdata[PORT_WAKE]
        ^ taken_rdata[PORT_WAKE];

    // Admission view of the incoming request
    assign req_ended = cell_rdata[PORT_SIDE].ended ^ awake_rdata[1];

    // Check parity on every port that is used
    logic cell_port_bad;
    logic wake_port_bad;
    logic req_port_bad;
    logic rec_port_bad;

    assign cell_port_bad = cell_bad[PORT_CELL] || woken_bad[PORT_CELL] || taken_bad[PORT_CELL]
        || awake_bad[0] || skipped_bad[PORT_CELL];
    assign wake_port_bad = wake_valid && (cell_bad[PORT_WAKE] || woken_bad[PORT_WAKE]
        || taken_bad[PORT_WAKE] || skipped_bad[PORT_WAKE]);
    assign req_port_bad = req_valid && (cell_bad[PORT_SIDE] || awake_bad[1]);
    assign rec_port_bad = rec_valid && skipped_bad[PORT_SIDE];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_bad  <= 1'b0;
        table_chan <= '0;
      end else begin
        table_bad <= cell_port_bad || wake_port_bad || req_port_bad || rec_port_bad;
        if (rec_port_bad) begin
          table_chan <= rec_chan;
        end
        if (req_port_bad) begin
          table_chan <= req_chan;
        end
        if (wake_port_bad) begin
          table_chan <= wake_chan;
        end
        if (cell_port_bad) begin
          table_chan <= chan;
        end
      end
    end

    logic unused_start;
    assign unused_start = start;
  end

endmodule
