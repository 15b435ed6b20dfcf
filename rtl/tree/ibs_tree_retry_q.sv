// Retry channel queue

module ibs_tree_retry_q #(
    parameter int unsigned CH_W = 4,
    parameter int unsigned NCH = 16,
    parameter int unsigned COPIES = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        push,
    input  logic [  CH_W-1:0]           push_ch,
    input  logic                        pop,
    output logic [  CH_W-1:0]           head_ch,
    output logic [COPIES-1:0][CH_W-1:0] head_copy,
    output logic                        empty
);

  localparam int unsigned FLOP_MAX = 64;

  if (NCH <= FLOP_MAX) begin : g_flop
    logic full;
    logic [$clog2(NCH+1)-1:0] count;

    ibs_fifo #(
        .WIDTH(CH_W),
        .DEPTH(NCH)
    ) u_fifo (
        .clk  (clk),
        .rst_n(rst_n && !clear),
        .push (push),
        .wdata(push_ch),
        .pop  (pop),
        .rdata(head_ch),
        .full (full),
        .empty(empty),
        .count(count)
    );

    assign head_copy = {COPIES{head_ch}};

    logic unused;
    assign unused = full ^ ^count;
  end else begin : g_ram
    localparam int unsigned A_W = $clog2(NCH);

    logic [A_W-1:0] wr_ptr;
    logic [A_W-1:0] rd_ptr;
    logic [A_W:0] stored;
    logic head_valid;
    logic [CH_W-1:0] head;
    logic next_valid;
    logic [CH_W-1:0] next;
    logic fetching;
    logic fetch;
    logic [1:0] kept;
    logic to_buf;
    logic to_ram;
    logic arrive;
    logic [CH_W-1:0] arrive_ch;
    logic [CH_W-1:0] rdata;
    (* keep *) logic ram_we;
    (* keep *) logic [A_W-1:0] ram_waddr;
    (* keep *) logic [CH_W-1:0] ram_wdata;

    // Two registers ahead of the RAM, so one entry leaves per cycle while the next is read
    assign empty     = !head_valid;
    assign head_ch   = head;
    assign kept      = 2'(head_valid) + 2'(next_valid) - 2'(pop);
    assign fetch     = stored != '0 && kept + 2'(fetching) < 2'd2;
    assign to_buf    = push && stored == '0 && !ram_we && !fetching && kept < 2'd2;
    assign to_ram    = push && !to_buf;
    assign arrive    = fetching || to_buf;
    assign arrive_ch = fetching ? rdata : push_ch;

    ibs_ram_1r1w #(
        .WIDTH(CH_W),
        .DEPTH(NCH)
    ) u_ram (
        .clk  (clk),
        .we   (ram_we),
        .waddr(ram_waddr),
        .wdata(ram_wdata),
        .re   (fetch),
        .raddr(rd_ptr),
        .rdata(rdata)
    );

    // Write the RAM a cycle after the push from registers, and count the entry as stored only
    // then, so a fetch never reads a word that is still being written
    always_ff @(posedge clk) begin
      ram_waddr <= wr_ptr;
      ram_wdata <= push_ch;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        ram_we <= 1'b0;
        wr_ptr <= '0;
        rd_ptr <= '0;
        stored <= '0;
        head_valid <= 1'b0;
        head <= '0;
        next_valid <= 1'b0;
        next <= '0;
        fetching <= 1'b0;
      end else begin
        fetching <= fetch;
        ram_we   <= to_ram;
        if (to_ram) begin
          wr_ptr <= wr_ptr + 1'b1;
        end
        if (fetch) begin
          rd_ptr <= rd_ptr + 1'b1;
        end
        stored <= stored + (A_W + 1)'(ram_we) - (A_W + 1)'(fetch);

        // Shift out the popped head
        if (pop) begin
          head <= next;
          head_valid <= next_valid;
          next_valid <= 1'b0;
        end

        // Place an arriving entry in the first free register
        if (arrive && kept == '0) begin
          head_valid <= 1'b1;
          head <= arrive_ch;
        end else if (arrive) begin
          next_valid <= 1'b1;
          next <= arrive_ch;
        end
      end
    end

    // Copy the head for each group of read pins that the cell drives from it
    if (COPIES > 1) begin : g_copies
      (* keep *) logic [COPIES-1:0][CH_W-1:0] head_r;

      always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
          head_r <= '0;
        end else if (arrive && kept == '0) begin
          head_r <= {COPIES{arrive_ch}};
        end else if (pop) begin
          head_r <= {COPIES{next}};
        end
      end

      assign head_copy = head_r;
    end else begin : g_single
      assign head_copy = head;
    end
  end

endmodule
