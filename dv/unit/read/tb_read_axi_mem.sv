// Behavioural AXI read subordinate

module tb_read_axi_mem
  import tb_read_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  6:0] arid,
    input  logic [ 47:0] araddr,
    input  logic [  7:0] arlen,
    input  logic         arvalid,
    output logic         arready,
    output logic [  6:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_at;
    int unsigned err_beat;
    logic [1:0] err_resp;
    bit hang;
  } burst_t;

  burst_t bursts[int unsigned];
  bit outstanding[128];
  int unsigned serial = 0;
  int unsigned current = 0;
  bit current_stray = 0;
  longint unsigned cycle = 0;
  int unsigned ar_seen = 0;

  // Accept AR, return R beats in random order
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      bursts.delete();
      foreach (outstanding[i]) outstanding[i] = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      current_stray = 0;
    end else begin
      if (arvalid && arready) begin
        burst_t b;
        if (outstanding[arid]) begin
          ar_reuse++;
          fail($sformatf("ARID %0d reissued before its RLAST", arid));
        end
        outstanding[arid] = 1;
        b.id = arid;
        b.addr = araddr;
        b.beats = arlen + 1;
        b.sent = 0;
        // A beat is offered after the edge in which it falls due, so one cycle
        // less makes the latency the distance between the two handshakes.
        b.ready_at = cycle + lat_min + $urandom_range(lat_max - lat_min) - 1;
        b.err_beat = $urandom_range(arlen);
        b.err_resp = 2'b00;
        b.hang = 0;
        if (slverr_left.exists(b.addr) && slverr_left[b.addr] > 0) begin
          slverr_left[b.addr]--;
          b.err_resp = 2'b10;
        end else if (decerr_at.exists(b.addr)) begin
          b.err_resp = 2'b11;
        end
        if (hang_at.exists(b.addr)) begin
          b.hang = 1;
          hang_at.delete(b.addr);
        end
        bursts[serial++] = b;
        ar_seen++;
      end
      arready <= $urandom_range(99) >= ar_busy_pct;

      if (rvalid && rready) begin
        if (current_stray) begin
          current_stray = 0;
        end else begin
          bursts[current].sent++;
          if (rlast) begin
            outstanding[bursts[current].id] = 0;
            bursts.delete(current);
          end
        end
      end

      if (!rvalid || rready) begin
        int unsigned ready[$];
        ready.delete();
        rvalid <= 1'b0;
        foreach (bursts[k]) begin
          if (bursts[k].ready_at <= cycle && (!bursts[k].hang || hang_release)) begin
            ready.push_back(k);
          end
        end
        if (stray_ids.size() > 0) begin
          rid <= 7'(stray_ids.pop_front());
          rdata <= '1;
          rresp <= 2'b00;
          rlast <= 1'b1;
          rvalid <= 1'b1;
          current_stray = 1;
        end else if (ready.size() > 0 && $urandom_range(99) >= r_gap_pct) begin
          burst_t b;
          current = oldest_first ? ready[0] : ready[$urandom_range(ready.size()-1)];
          b = bursts[current];
          rid <= 7'(b.id);
          rresp <= b.sent == b.err_beat ? b.err_resp : 2'b00;
          rdata <= b.err_resp != 2'b00 && b.sent == b.err_beat ? ~line_data(
              b.addr
          ) : line_data(
              b.addr + 64 * b.sent
          );
          rlast <= b.sent == b.beats - 1;
          rvalid <= 1'b1;
        end
      end
    end
  end

endmodule
