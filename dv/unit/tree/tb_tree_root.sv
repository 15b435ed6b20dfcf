// Root consumer and output checker

module tb_tree_root #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = 132
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic active,
    input logic stop,
    ibs_tree_out_if.out out
);
  import tb_tree_pkg::*;

  int granted;
  int pause;
  bit have_previous;
  entry_t previous;
  int pending_run[$];
  int pending_index[$];

  function automatic string show(entry_t entry);
    return $sformatf("key %h run %0d tag %0d eot %0d", entry.key[KEY_W-1:0], entry.run, entry.tag,
                     entry.eot);
  endfunction

  function automatic void check_entry();
    entry_t seen;
    entry_t want;
    int run = int'(out.run);
    seen = '0;
    seen.key = key_t'(out.key);
    seen.run = 16'(out.run);
    seen.tag = out.tag;
    seen.eot = out.eot;

    if (fin_seen) begin
      error($sformatf("entry after the fin entry: fin %0d %s", out.fin, show(seen)));
      return;
    end

    if (out.fin) begin
      if (out_count != expected.size()) begin
        error($sformatf("fin entry after %0d of %0d entries", out_count, expected.size()));
      end
      fin_seen = 1;
      fin_cycle = cycle;
      last_progress = cycle;
      return;
    end

    if (out.eot) tiles_left++;
    out_cycle.push_back(cycle);
    hold_at_out.push_back(hold_count);
    last_progress = cycle;
    out_count++;
    if (!check_outputs) return;

    // Compare with the reference stream
    if (out_count > expected.size()) begin
      error($sformatf("extra entry %0d: %s", out_count - 1, show(seen)));
      return;
    end
    want = expected[out_count-1];
    if (seen.key != want.key[KEY_W-1:0] || seen.run != want.run || seen.tag != want.tag ||
        seen.eot != want.eot) begin
      error($sformatf(
            "entry %0d is %s, expected %s (run %0d entry %0d)",
            out_count - 1,
            show(
                seen
            ),
            show(
                want
            ),
            want.run,
            want.index
            ));
    end

    // Check the run's own sequence and that the key left the leaf first
    if (run >= runs_used || consumed[run] >= run_len[run]) begin
      error($sformatf("entry %0d from run %0d, which has no entry left", out_count - 1, run));
    end else begin
      entry_t next = run_entry(run, consumed[run]);
      if (seen.key != next.key[KEY_W-1:0] || seen.tag != next.tag) begin
        error($sformatf(
              "run %0d entry %0d out of sequence: %s, expected tag %0d key %h",
              run,
              consumed[run],
              show(
                  seen
              ),
              next.tag,
              next.key[KEY_W-1:0]
              ));
      end
      pending_run.push_back(run);
      pending_index.push_back(consumed[run]);
      consumed[run]++;
    end

    // Check pair order within the tile
    if (have_previous && {seen.key, seen.run} < {previous.key, previous.run}) begin
      error($sformatf("order: entry %0d %s follows %s", out_count - 1, show(seen), show(previous)));
    end
    previous = seen;
    have_previous = !seen.eot;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      out.req <= 1'b0;
      granted = 0;
      pause = 0;
      have_previous = 0;
    end else begin
      if (start) begin
        granted = 0;
        pause = 0;
        have_previous = 0;
      end

      // Check last cycle's entries against pops, which may land in the same cycle
      while (pending_run.size() > 0) begin
        int run;
        int index;
        run   = pending_run.pop_front();
        index = pending_index.pop_front();
        if (index >= popped[run]) begin
          error($sformatf("run %0d entry %0d left the root before its leaf pop", run, index));
        end
      end

      // Entries may only use credits granted in earlier cycles
      if (out.valid) begin
        if (granted == 0) error("tree output without a credit");
        else granted--;
        check_entry();
      end
      if (out.req) granted++;

      // Next request
      if (pause > 0) begin
        pause--;
      end else if (pause_permille > 0 && $urandom_range(999) < pause_permille) begin
        pause = $urandom_range(pause_max);
      end
      out.req <= active && !stop && !fin_seen && pause == 0 && granted < credit_cap &&
          $urandom_range(
          99
      ) < req_pct;
    end
  end

endmodule
