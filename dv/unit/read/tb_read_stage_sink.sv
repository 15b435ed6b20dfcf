// Behavioural staging sink

module tb_read_stage_sink
  import tb_read_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              drop_credits,
    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic [LEVELS-1:0] beat_run,
    input  logic              beat_half,
    input  logic [       1:0] beat_num,
    input  logic [     511:0] beat_data,
    input  logic              beat_seed,
    input  logic [       1:0] beat_seed_slot,
    input  logic              beat_seed_only,
    input  logic              chunk_valid,
    input  logic [LEVELS-1:0] chunk_run,
    input  logic              chunk_half,
    input  logic [       1:0] chunk_first,
    input  logic [       2:0] chunk_count,
    input  logic              chunk_last,
    input  logic [      27:0] chunk_number,
    input  logic              pick_credit,
    output logic              pick_valid,
    output logic [LEVELS-1:0] pick_run
);

  typedef struct {
    int unsigned run;
    bit half;
    longint unsigned due;
  } refill_t;

  logic [511:0] held[int unsigned];
  int unsigned next_chunk[MAX_RUNS];
  bit finished[MAX_RUNS];
  bit seed_seen[MAX_RUNS];
  refill_t refills[$];
  refill_t waiting[$];
  int unsigned credits = 0;
  int unsigned picks_sent = 0;
  longint unsigned cycle = 0;
  bit withdraw = 0;

  function automatic int unsigned slot_key(int unsigned run, bit half, int unsigned beat);
    return run * 8 + half * 4 + beat;
  endfunction

  // Forget every run of the last job
  function automatic void clear();
    held.delete();
    refills.delete();
    waiting.delete();
    withdraw = 1;
    for (int r = 0; r < MAX_RUNS; r++) begin
      next_chunk[r] = run_first[r] / 4;
      finished[r]   = 0;
      seed_seen[r]  = 0;
    end
  endfunction

  // Expect a run again after a reload
  function automatic void restart(int unsigned r);
    next_chunk[r] = run_first[r] / 4;
    finished[r] = 0;
    seed_seen[r] = 0;
    if (runs_done > 0) runs_done--;
  endfunction

  // Check a beat marked as carrying the seed entry of a resumed run
  function automatic void check_seed(int unsigned r, int unsigned beat, int unsigned slot,
                                     logic [511:0] data, bit only);
    int unsigned e;
    int unsigned c;
    int unsigned per_beat;
    logic [511:0] line;
    e = run_first[r] - 1;
    c = e / 4;
    per_beat = 4 / chunk_beats();
    if (run_first[r] == 0 || run_first[r] >= run_length[r] || slot != e % 4 ||
        beat != slot / per_beat || only != (run_first[r] % 4 == 0)) begin
      fail($sformatf("run %0d: seed beat %0d slot %0d only %0d for first %0d", r, beat, slot, only,
                     run_first[r]));
      return;
    end
    if (next_chunk[r] != run_first[r] / 4 || finished[r]) begin
      fail($sformatf("run %0d: seed beat after its first chunk", r));
    end
    // A failed attempt may deliver a bad seed, so only the last one before the
    // first chunk has to be right
    line = line_data(run_base[r] + longint'(c) * 64 * chunk_beats() + 64 * beat);
    seed_seen[r] = data == line;
  endfunction

  // Check one chunk against memory
  function automatic void check_chunk(int unsigned r, bit half, int unsigned first,
                                      int unsigned count, bit last, int unsigned number);
    int unsigned c;
    int unsigned lo;
    int unsigned limit;
    longint unsigned addr;
    c = next_chunk[r];
    if (r >= num_runs || finished[r]) begin
      fail($sformatf("chunk event for run %0d after its last", r));
      return;
    end
    if (number != c) fail($sformatf("run %0d: chunk number %0d, expected %0d", r, number, c));
    if (run_first[r] > 0 && run_first[r] < run_length[r] && c == run_first[r] / 4 && !seed_seen[r]) begin
      fail($sformatf("run %0d: first chunk shown without a good seed entry", r));
    end
    if (run_first[r] == run_length[r]) begin
      if (count != 0 || !last) begin
        fail($sformatf("run %0d is empty but got count %0d last %0d", r, count, last));
      end
      finished[r] = 1;
      runs_done++;
      return;
    end
    lo = c == run_first[r] / 4 ? run_first[r] % 4 : 0;
    limit = 4 * c + 4 > run_length[r] ? run_length[r] - 4 * c : 4;
    if (half != c % 2 || first != lo || count != limit - lo || last != (4 * c + 4 >= run_length[r])) begin
      fail(
          $sformatf(
          "run %0d chunk %0d: half %0d first %0d count %0d last %0d", r, c, half, first, count, last
          ));
    end
    for (int b = 0; b < chunk_beats(); b++) begin
      addr = run_base[r] + longint'(c) * 64 * chunk_beats() + 64 * b;
      if (!held.exists(slot_key(r, half, b))) begin
        fail($sformatf("run %0d chunk %0d beat %0d never arrived", r, c, b));
      end else if (held[slot_key(r, half, b)] != line_data(addr)) begin
        fail($sformatf("run %0d chunk %0d beat %0d holds wrong data", r, c, b));
      end
      held.delete(slot_key(r, half, b));
    end
    next_chunk[r] = c + 1;
    if (last) begin
      finished[r] = 1;
      runs_done++;
    end
  endfunction

  // Take beats, check chunks and answer credits with picks
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      beat_ready   <= 1'b0;
      pick_valid   <= 1'b0;
      refills.delete();
      waiting.delete();
      credits = 0;
    end else begin
      if (beat_valid && beat_ready) begin
        if (beat_seed) begin
          check_seed(32'(beat_run), 32'(beat_num), 32'(beat_seed_slot), beat_data, beat_seed_only);
        end
        if (!beat_seed_only) held[slot_key(32'(beat_run), beat_half, 32'(beat_num))] = beat_data;
      end
      beat_ready <= $urandom_range(99) >= stage_busy_pct;

      if (chunk_valid) begin
        refill_t f;
        chunk_events++;
        check_chunk(32'(chunk_run), chunk_half, 32'(chunk_first), 32'(chunk_count), chunk_last,
                    32'(chunk_number));
        f.run  = 32'(chunk_run);
        f.half = chunk_half;
        f.due  = cycle + $urandom_range(refill_delay_max);
        refills.push_back(f);
        // Staging asks for a run's second chunk when its first chunk arrives
        if (32'(chunk_number) == run_first[32'(chunk_run)] / 4 && !chunk_last) begin
          f.half = !chunk_half;
          refills.push_back(f);
        end
      end

      // Credits are dropped at start and flush, as staging drops them
      if (withdraw || drop_credits) credits = 0;
      if (pick_credit && !withdraw && !drop_credits) credits++;

      // A due request waits for a pick
      if (refills.size() > 0 && refills[0].due <= cycle) begin
        waiting.push_back(refills.pop_front());
      end

      // Pick any waiting request while a credit is held
      pick_valid <= 1'b0;
      if (credits > 0 && waiting.size() > 0 && !withdraw && !drop_credits) begin
        int unsigned k;
        k = $urandom_range(waiting.size() - 1);
        pick_valid <= 1'b1;
        pick_run <= LEVELS'(waiting[k].run);
        waiting.delete(k);
        credits--;
        picks_sent++;
      end
      withdraw = 0;
    end
  end

endmodule
