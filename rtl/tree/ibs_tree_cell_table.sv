// Tree cell channel tables

module ibs_tree_cell_table #(
    parameter int unsigned CH_W = 4,
    parameter int unsigned OWED_W = 4,
    parameter int unsigned OWED_INIT = 8,
    parameter int unsigned TABLE_MAX = 256,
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
    input logic              requeue,

    // Woken channel, and its address a cycle ahead
    input  logic [  CH_W-1:0] wake_next_chan,
    input  logic              wake_valid,
    input  logic [  CH_W-1:0] wake_chan,
    output logic [OWED_W-1:0] wake_owed,
    output logic              wake_queued,
    output logic              wake_exh_a,
    output logic              wake_exh_b,
    output logic              wake_tag,
    input  logic              wake_enq,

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
        end
      end else if (start) begin
        for (int unsigned c = 0; c < NCH; c++) begin
          owed_q[c] <= OWED_W'(OWED_INIT);
        end
      end else begin
        if (write) begin
          owed_q[chan]  <= owed_new;
          exh_a_q[chan] <= exh_a_new;
          exh_b_q[chan] <= exh_b_new;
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

    assign clearing   = 1'b0;
    assign table_bad  = 1'b0;
    assign table_chan = '0;

    logic unused_flop;
    assign unused_flop = ^{next_chan, wake_next_chan, wake_valid, deq_tag};
  end else begin : g_ram
    localparam int unsigned PORTS = 2;
    localparam int unsigned PORT_CELL = 0;
    localparam int unsigned PORT_WAKE = 1;

    // Owed counts are kept relative to their job-start value, so a swept word starts the job
    typedef struct packed {
      logic [OWED_W-1:0] owed_rel;
      logic exh_a;
      logic exh_b;
      logic requeued;
    } cell_word_t;

    // A channel is queued while its three toggles, one per writer, differ in parity
    logic [2:0] part_clearing;
    cell_word_t cell_wdata;
    cell_word_t [PORTS-1:0] cell_rdata;
    logic [PORTS-1:0] woken_rdata;
    logic [PORTS-1:0] taken_rdata;
    logic [PORTS-1:0] cell_bad;
    logic [PORTS-1:0] woken_bad;
    logic [PORTS-1:0] taken_bad;
    logic [PORTS-1:0][CH_W-1:0] port_raddr;

    assign port_raddr[PORT_CELL] = next_chan;
    assign port_raddr[PORT_WAKE] = wake_next_chan;

    ibs_tree_table #(
        .WIDTH($bits(cell_word_t)),
        .DEPTH(NCH),
        .PORTS(PORTS)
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
        .PORTS(PORTS)
    ) u_woken (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .clearing(part_clearing[1]),
        .we      (wake_enq),
        .waddr   (wake_chan),
        .wdata   (!woken_rdata[PORT_WAKE]),
        .re      ('1),
        .raddr   (port_raddr),
        .rdata   (woken_rdata),
        .rbad    (woken_bad)
    );

    ibs_tree_table #(
        .WIDTH(1),
        .DEPTH(NCH),
        .PORTS(PORTS)
    ) u_taken (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .clearing(part_clearing[2]),
        .we      (deq),
        .waddr   (deq_chan),
        .wdata   (deq_tag),
        .re      ('1),
        .raddr   (port_raddr),
        .rdata   (taken_rdata),
        .rbad    (taken_bad)
    );

    assign clearing = |part_clearing;

    // Decision stage view
    assign owed = cell_rdata[PORT_CELL].owed_rel ^ OWED_W'(OWED_INIT);
    assign exh_a = cell_rdata[PORT_CELL].exh_a;
    assign exh_b = cell_rdata[PORT_CELL].exh_b;
    assign queued = cell_rdata[PORT_CELL].requeued ^ woken_rdata[PORT_CELL]
        ^ taken_rdata[PORT_CELL];

    // The dequeue writes back the toggle that makes the channel unqueued again
    assign requeue_tag = !taken_rdata[PORT_CELL];
    assign wake_tag = !taken_rdata[PORT_WAKE];

    always_comb begin
      cell_wdata.owed_rel = owed_new ^ OWED_W'(OWED_INIT);
      cell_wdata.exh_a = exh_a_new;
      cell_wdata.exh_b = exh_b_new;
      cell_wdata.requeued = cell_rdata[PORT_CELL].requeued ^ requeue;
    end

    // Wake view
    assign wake_owed = cell_rdata[PORT_WAKE].owed_rel ^ OWED_W'(OWED_INIT);
    assign wake_exh_a = cell_rdata[PORT_WAKE].exh_a;
    assign wake_exh_b = cell_rdata[PORT_WAKE].exh_b;
    assign wake_queued = cell_rdata[PORT_WAKE].requeued ^ woken_rdata[PORT_WAKE]
        ^ taken_rdata[PORT_WAKE];

    // Check parity on both ports
    logic cell_port_bad;
    logic wake_port_bad;

    assign cell_port_bad = cell_bad[PORT_CELL] || woken_bad[PORT_CELL] || taken_bad[PORT_CELL];
    assign wake_port_bad = wake_valid
        && (cell_bad[PORT_WAKE] || woken_bad[PORT_WAKE] || taken_bad[PORT_WAKE]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_bad  <= 1'b0;
        table_chan <= '0;
      end else begin
        table_bad <= cell_port_bad || wake_port_bad;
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
