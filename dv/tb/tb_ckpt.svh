// Checkpoint and resume plans

  localparam int unsigned CKPT_RUNS = 1 << LEVELS;
  localparam int unsigned CKPT_BYTES = 256 + 8 * CKPT_RUNS;
  localparam addr_t CKPT_AREA_B_OFFSET = 48'h8_0000;
  localparam logic [31:0] CKPT_MAGIC = 32'h4942_5343;
  localparam int unsigned CKPT_BUDGET = 4096;
  localparam int unsigned CKPT_CYCLES_SLACK = 8;
  localparam logic [11:0] REG_CKPT_WRITTEN = 12'h1A8;
  localparam logic [11:0] REG_CKPT_CYCLES = 12'h1AC;
  localparam logic [11:0] REG_CKPT_UNCORR = 12'h14C;

  typedef struct {
    string kind;
    string trigger;
    longint unsigned value;
  } ckpt_stop_t;

  typedef struct {
    int unsigned offset;
    logic [7:0]  mask;
  } ckpt_flip_t;

  typedef struct {
    addr_t addr;
    logic [7:0] mask;
  } ckpt_poke_t;

  typedef struct {
    string kind;
    addr_t addr;
    bit in_load;
    int unsigned value;
  } ckpt_arm_t;

  typedef struct {
    bit given;
    int unsigned status;
    int unsigned unit;
    int unsigned code;
    int unsigned run;
    int unsigned offset;
    int unsigned flags;
  } ckpt_expect_t;

  typedef struct {
    bit given;
    addr_t addr;
    int unsigned run;
    int unsigned index;
  } pay_flip_t;

  typedef struct {
    bit given;
    bit arrived;
    int unsigned run;
  } table_flip_t;

  typedef struct {
    pay_flip_t pay_flip;
    table_flip_t table_flip;
    int unsigned queue_flip;
    pay_flip_t key_flip;
    bit order_flip_given;
    int unsigned order_flip_run;
    bit state_flip_given;
    int unsigned state_flip_run;
    bit count_flip_given;
    longint unsigned count_flip_at;
    bit out_flip_given;
    longint unsigned out_flip_line;
    int unsigned out_flip_byte;
    int unsigned out_flip_count;
    bit tree_flip_given;
    longint unsigned tree_flip_at;
    int unsigned tree_flip_target;
    bit parity_flip_given;
    longint unsigned parity_flip_at;
    int unsigned parity_flip_target;
    int unsigned parity_flip_pos;
    bit tag_flip_given;
    longint unsigned tag_flip_at;
    int unsigned tag_flip_target;
    int unsigned tag_flip_pos;
    int unsigned free_flip_bits;
    longint unsigned free_flip_after;
    bit out_ecc_given;
    string out_ecc_fifo;
    longint unsigned out_ecc_line;
    int unsigned out_ecc_bits;
    int unsigned offset_flip_bits;
    int unsigned offset_flip_run;
    longint unsigned offset_flip_at;
    bit info;
    bit reset_after;
    bit fresh;
    bit scrub;
    bit write_stop_given;
    bit lost_ckpt;
    bit lost_error;
    bit lost_done;
    bit counts_given;
    longint unsigned counts_out;
    bit counts_in_all;
    longint unsigned write_stop_at;
    ckpt_stop_t stops[$];
    ckpt_flip_t flips[$];
    ckpt_poke_t pokes[$];
    ckpt_arm_t arms[$];
    ckpt_expect_t outcome;
    bit budget;
    int unsigned stop_reads;
  } ckpt_attempt_t;

  typedef struct {
    logic [15:0] tag;
    logic [7:0]  opcode;
    logic [7:0]  status;
    logic [7:0]  unit;
    logic [7:0]  code;
    logic [7:0]  flags;
    logic [31:0] run;
    logic [31:0] offset;
    logic [63:0] out_count;
    logic [63:0] out_sum;
    logic [63:0] in_count;
    logic [63:0] in_sum;
  } record_t;

  // Plan from job.txt and order.txt
  bit ckpt_mode = 1'b0;
  bit soak_mode = 1'b0;
  int unsigned ckpt_attempt_count;
  ckpt_attempt_t ckpt_plan[int];
  logic [63:0] total_out_count;
  logic [63:0] total_out_sum;
  logic [63:0] total_in_count;
  logic [63:0] total_in_sum;
  int unsigned run_length[int];
  logic [63:0] run_crc[int][$];
  int unsigned order_run[$];
  logic [63:0] order_crc[$];
  logic [131:0] order_key[$];
  bit corrupt_given = 1'b0;
  int unsigned corrupt_run;
  int unsigned corrupt_index;
  logic [63:0] corrupt_crc;
  line_t original_desc;
  bit start_given = 1'b0;
  addr_t start_area;
  line_t expect_data[addr_t];

  // Port monitor state of the current attempt
  addr_t load_lo;
  addr_t load_hi;
  addr_t write_lo;
  addr_t write_hi;
  addr_t record_addr;
  longint unsigned attempt_rd_beats;
  longint unsigned load_ars;
  longint unsigned ckpt_aws;
  longint unsigned out_aws;
  longint unsigned out_pending;
  addr_t out_aw_top;
  bit out_aw_seen;
  addr_t record_aw_queue[WR_IDS][$];
  bit record_b_queue[WR_IDS][$];
  addr_t ar_addr_of_id[128];
  pay_flip_t pay_flip;
  longint pay_flip_due = -1;
  longint last_data_resp = -1;
  longint record_b_cycle = -1;
  longint record_aw_cycle = -1;
  longint withheld_aw_cycle = -1;
  int offset_flipped_run = -1;

  function automatic void ckpt_clear_monitor();
    attempt_rd_beats = 0;
    load_ars = 0;
    ckpt_aws = 0;
    out_aws = 0;
    out_aw_top = '0;
    out_aw_seen = 1'b0;
    last_data_resp = -1;
    record_b_cycle = -1;
    record_aw_cycle = -1;
    withheld_aw_cycle = -1;
    phase_clear();
  endfunction

  // Watch the AXI ports for triggers and the budget
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WR_IDS; i++) begin
        record_aw_queue[i].delete();
        record_b_queue[i].delete();
      end
      out_pending = 0;
    end else begin
      if (m_axi_rd_arvalid && m_axi_rd_arready && m_axi_rd_araddr >= load_lo
          && m_axi_rd_araddr < load_hi)
        load_ars++;
      if (m_axi_rd_arvalid && m_axi_rd_arready) ar_addr_of_id[m_axi_rd_arid] = m_axi_rd_araddr;
      if (m_axi_rd_rvalid && m_axi_rd_rready) begin
        attempt_rd_beats++;
        if (m_axi_rd_rlast) begin
          last_data_resp = longint'(cycle);
          if (pay_flip.given && pay_flip_due < 0 && ar_addr_of_id[m_axi_rd_rid] == pay_flip.addr
              && m_axi_rd_rresp == RESP_OKAY)
            pay_flip_due = longint'(cycle) + PAY_FLIP_DELAY;
        end
      end
      if (m_axi_wr_awvalid && m_axi_wr_awready) begin
        // Pair each B with its burst by ID, leaving out a B the memory model withholds
        if (!wr_nob_addr.exists(m_axi_wr_awaddr) && 32'(m_axi_wr_awid) < WR_IDS)
          record_b_queue[m_axi_wr_awid].push_back(u_dut.u_write_mgr.aw_record);
        if (!u_dut.u_write_mgr.aw_record) begin
          if (wr_nob_addr.exists(m_axi_wr_awaddr)) withheld_aw_cycle = longint'(cycle);
          out_aws++;
          out_pending++;
          if (!out_aw_seen || m_axi_wr_awaddr > out_aw_top) out_aw_top = m_axi_wr_awaddr;
          out_aw_seen = 1'b1;
        end else begin
          // Keep record addresses per ID, so a late B on a retired ID pairs with its own record
          if (!wr_nob_addr.exists(m_axi_wr_awaddr) && 32'(m_axi_wr_awid) < WR_IDS)
            record_aw_queue[m_axi_wr_awid].push_back(m_axi_wr_awaddr);
          if (m_axi_wr_awaddr == record_addr && record_aw_cycle < 0)
            record_aw_cycle = longint'(cycle);
          if (m_axi_wr_awaddr >= write_lo && m_axi_wr_awaddr < write_hi) ckpt_aws++;
        end
      end
      if (m_axi_wr_bvalid && m_axi_wr_bready) begin
        bit record_b;
        record_b = 1'b0;
        if (32'(m_axi_wr_bid) < WR_IDS && record_b_queue[m_axi_wr_bid].size() > 0)
          record_b = record_b_queue[m_axi_wr_bid].pop_front();
        if (!record_b) begin
          if (out_pending > 0) out_pending--;
          last_data_resp = longint'(cycle);
        end else if (record_aw_queue[m_axi_wr_bid].size() > 0) begin
          if (record_aw_queue[m_axi_wr_bid].pop_front() == record_addr && record_aw_cycle >= 0)
            record_b_cycle = longint'(cycle);
        end
      end
    end
  end

  // Flip two bits of one payload quarter once its chunk has landed. The entry's
  // line is taken from the staging beat that carries it, as doc/staging.rst gives
  // for testbenches: bank line mod 8, row line / 8.
  localparam int unsigned PAY_FLIP_DELAY = 16;
  localparam int unsigned PAY_FLIP_WAIT = 2000;
  localparam int unsigned PAY_QUARTER_BITS = 137;

  bit pay_flip_issued = 1'b0;
  longint pay_flip_line = -1;
  longint pay_flip_line_cycle = -1;

  function automatic int unsigned pay_flip_word(pay_flip_t flip);
    int unsigned slot = flip.index % 4;
    int unsigned entry_bytes = entry_bytes_of_job();
    return (entry_bytes == 16) ? 0 : (entry_bytes == 32) ? slot / 2 : slot;
  endfunction

  // Follow the flipped chunk's burst from its AR to the staging beat of the entry
  always @(posedge clk) begin
    if (!rst_n || !pay_flip.given) begin
      pay_flip_issued = 1'b0;
      pay_flip_line = -1;
    end else begin
      if (m_axi_rd_arvalid && m_axi_rd_arready && m_axi_rd_araddr == pay_flip.addr)
        pay_flip_issued = 1'b1;
      if (pay_flip_issued && u_dut.beat_link.valid && u_dut.beat_link.ready
          && u_dut.beat_link.line_valid && int'(u_dut.beat_link.run) == pay_flip.run
          && u_dut.beat_link.half == 1'((pay_flip.index / 4) % 2)
          && int'(u_dut.beat_link.beat) == pay_flip_word(pay_flip)) begin
        pay_flip_line = longint'(u_dut.beat_link.line);
        pay_flip_line_cycle = longint'(cycle);
      end
    end
  end

  function automatic void flip_payload(pay_flip_t flip);
    int unsigned slot = flip.index % 4;
    int unsigned entry_bytes = entry_bytes_of_job();
    int unsigned quarter = (entry_bytes == 16) ? slot : (entry_bytes == 32) ? 2 * (slot % 2) : 0;
    int unsigned bank = int'(pay_flip_line % 8);
    int unsigned row = int'(pay_flip_line / 8);
    int unsigned low = PAY_QUARTER_BITS * quarter + 5;
    int unsigned high = PAY_QUARTER_BITS * quarter + 90;
    case (bank)
      0: begin
        u_dut.u_staging.u_pay.g_bank[0].u_bank.u_ram.g_model.mem[row][low] ^= 1'b1;
        u_dut.u_staging.u_pay.g_bank[0].u_bank.u_ram.g_model.mem[row][high] ^= 1'b1;
      end
      1: begin
        u_dut.u_staging.u_pay.g_bank[1].u_bank.u_ram.g_model.mem[row][low] ^= 1'b1;
        u_dut.u_staging.u_pay.g_bank[1].u_bank.u_ram.g_model.mem[row][high] ^= 1'b1;
      end
      2: begin
        u_dut.u_staging.u_pay.g_bank[2].u_bank.u_ram.g_model.mem[row][low] ^= 1'b1;
        u_dut.u_staging.u_pay.g_bank[2].u_bank.u_ram.g_model.mem[row][high] ^= 1'b1;
      end
      3: begin
        u_dut.u_staging.u_pay.g_bank[3].u_bank.u_ram.g_model.mem[row][low] ^= 1'b1;
        u_dut.u_staging.u_pay.g_bank[3].u_bank.u_ram.g_model.mem[row][high] ^= 1'b1;
      end
      4: begin
        u_dut.u_staging.u_pay.g_bank[4].u_bank.u_ram.g_model.mem[row][low] ^= 1'b1;
        u_dut.u_staging.u_pay.g_bank[4].u_bank.u_ram.g_model.mem[row][high] ^= 1'b1;
      end
      5: begin
        u_dut.u_staging.u_pay.g_bank[5].u_bank.u_ram.g_model.mem[row][low] ^= 1'b1;
        u_dut.u_staging.u_pay.g_bank[5].u_bank.u_ram.g_model.mem[row][high] ^= 1'b1;
      end
      6: begin
        u_dut.u_staging.u_pay.g_bank[6].u_bank.u_ram.g_model.mem[row][low] ^= 1'b1;
        u_dut.u_staging.u_pay.g_bank[6].u_bank.u_ram.g_model.mem[row][high] ^= 1'b1;
      end
      default: begin
        u_dut.u_staging.u_pay.g_bank[7].u_bank.u_ram.g_model.mem[row][low] ^= 1'b1;
        u_dut.u_staging.u_pay.g_bank[7].u_bank.u_ram.g_model.mem[row][high] ^= 1'b1;
      end
    endcase
    progress($sformatf(
             "double-bit flip in payload line %0d (bank %0d row %0d) quarter %0d (run %0d entry %0d)",
             pay_flip_line,
             bank,
             row,
             quarter,
             flip.run,
             flip.index
             ));
  endfunction

  // Flip once the burst has ended and the beat's bank queue has had time to write the line
  always @(negedge clk) begin
    if (pay_flip_due >= 0 && longint'(cycle) >= pay_flip_due) begin
      if (pay_flip_line >= 0 && longint'(cycle) >= pay_flip_line_cycle + PAY_FLIP_DELAY) begin
        flip_payload(pay_flip);
        pay_flip_due   = -1;
        pay_flip.given = 1'b0;
      end else if (longint'(cycle) >= pay_flip_due + PAY_FLIP_WAIT) begin
        fail_now($sformatf("no staging beat carried run %0d entry %0d for the payload flip",
                           pay_flip.run, pay_flip.index));
      end
    end
  end

  // Flip two bits of one count-table lane word. The lane RAMs exist only in
  // a build with the checkpoint manager, which mk/top.mk detects.
  localparam int unsigned TABLE_LANES = 16;

  event table_flip_event;
  int unsigned table_flip_line;
  int unsigned table_flip_lane;
  bit table_flip_arrived;

`ifdef IBS_TB_CKPT_TABLES
  for (genvar lane = 0; lane < TABLE_LANES; lane++) begin : g_table_flip
    always @(table_flip_event) begin
      if (table_flip_lane == lane && table_flip_arrived) begin
        u_dut.u_ckpt.u_arrived.g_lane[lane].u_lane.u_ram.g_model.mem[table_flip_line][3] ^= 1'b1;
        u_dut.u_ckpt.u_arrived.g_lane[lane].u_lane.u_ram.g_model.mem[table_flip_line][17] ^= 1'b1;
      end else if (table_flip_lane == lane) begin
        u_dut.u_ckpt.u_committed.g_lane[lane].u_lane.u_ram.g_model.mem[table_flip_line][3] ^= 1'b1;
        u_dut.u_ckpt.u_committed.g_lane[lane].u_lane.u_ram.g_model.mem[table_flip_line][17] ^= 1'b1;
      end
    end
  end
`endif

  task automatic flip_count_table(table_flip_t flip);
`ifndef IBS_TB_CKPT_TABLES
    fail_now("the count-table RAMs are not in this build");
`endif
    table_flip_line = flip.run / TABLE_LANES;
    table_flip_lane = flip.run % TABLE_LANES;
    table_flip_arrived = flip.arrived;
    ->table_flip_event;
    @(negedge clk);
    progress($sformatf(
             "double-bit flip in the %s count of run %0d (line %0d, lane %0d)",
             flip.arrived ? "arrived" : "committed",
             flip.run,
             table_flip_line,
             table_flip_lane
             ));
  endtask

  // Flip two bits of the entries codeword of a commit-queue word that still
  // waits in the RAM. With the queue in its own module the slot after the read
  // pointer is known, and without it every slot is flipped, so the next word
  // to drain is uncorrectable either way.
  localparam int unsigned QUEUE_FLIP_LOW = 150;
  localparam int unsigned QUEUE_FLIP_HIGH = 151;

  task automatic flip_commit_queue();
`ifdef IBS_TB_CKPT_QUEUE_SPLIT
    int unsigned slots = $size(u_dut.u_ckpt.u_commit.u_queue.u_ram.g_model.mem);
    int unsigned slot;
    while (u_dut.u_ckpt.u_commit.u_queue.ram_count < 2 && record_b_cycle < 0) @(negedge clk);
    slot = (int'(u_dut.u_ckpt.u_commit.u_queue.rd_ptr) + 1) % slots;
    u_dut.u_ckpt.u_commit.u_queue.u_ram.g_model.mem[slot][QUEUE_FLIP_LOW] ^= 1'b1;
    u_dut.u_ckpt.u_commit.u_queue.u_ram.g_model.mem[slot][QUEUE_FLIP_HIGH] ^= 1'b1;
    progress($sformatf(
             "double-bit flip in commit-queue slot %0d, %0d output bursts held", slot, out_pending
             ));
`elsif IBS_TB_CKPT_TABLES
    int unsigned slots = $size(u_dut.u_ckpt.u_queue.u_ram.g_model.mem);
    for (int unsigned slot = 0; slot < slots; slot++) begin
      u_dut.u_ckpt.u_queue.u_ram.g_model.mem[slot][QUEUE_FLIP_LOW] ^= 1'b1;
      u_dut.u_ckpt.u_queue.u_ram.g_model.mem[slot][QUEUE_FLIP_HIGH] ^= 1'b1;
    end
    progress(
        $sformatf(
        "double-bit flip in all %0d commit-queue words, %0d output bursts held", slots, out_pending
        ));
`else
    fail_now("the commit-queue RAM is not in this build");
`endif
  endtask

  // Hold output B responses until enough bursts wait, then flip and release
  task automatic queue_flip_when_held(int unsigned bursts);
    while (out_pending < bursts && record_b_cycle < 0) @(negedge clk);
    if (out_pending < bursts) begin
      error($sformatf("only %0d output bursts were held for the queue flip", out_pending));
      b_hold_output = 1'b0;
      return;
    end
    flip_commit_queue();
    b_hold_output = 1'b0;
  endtask

  // Flip the even-run parity bit of the first leaf arrival-table read of the
  // planned run pair on the item port, in a cycle with keys.rd_en
  `define TB_LEAF_ARRIVE u_dut.u_tree.g_level[LEVELS].g_leaf.u_src.u_table.g_copy[0].u_arrive

  logic [63:0] tree_flip_word;
  int tree_flip_run = -1;

  task automatic tree_flip_after(longint unsigned offset, int unsigned run);
    addr_t out_addr = addr_t'(original_desc[191:128]);
    while (!(out_aw_seen && out_aw_top >= out_addr + 48'(offset)) && record_b_cycle < 0)
      @(negedge clk);
    forever begin
      @(negedge clk);
      if (record_b_cycle >= 0) return;
      if (!u_dut.key_link.rd_en || 2 * int'(u_dut.key_link.rd_chan) != int'(run)) continue;
      tree_flip_run  = int'(run);
      tree_flip_word = 64'(`TB_LEAF_ARRIVE.rdata) ^ 64'd1;
      force `TB_LEAF_ARRIVE.rdata = tree_flip_word[$bits(`TB_LEAF_ARRIVE.rdata)-1:0];
      @(posedge clk);
      release `TB_LEAF_ARRIVE.rdata;
      progress($sformatf("parity flip in the leaf arrival-table read of run %0d", run));
      return;
    end
  endtask

  `undef TB_LEAF_ARRIVE

  // Flip the parity bit of the planned entry, found by its run and key slot
  // position, right after a store bank of cell 2 takes it
  `define TB_PARITY_BANK u_dut.u_tree.g_level[2].g_store.u_store.g_side[side].g_bank[bank].u_ram
  localparam int unsigned ENTRY_PARITY_BIT = ibs_pkg::ENT_RUN_LSB + LEVELS + KEY_W;
  localparam int unsigned ENTRY_POS_LSB = ibs_pkg::ENT_POS_LSB;
  localparam int unsigned ENTRY_RUN_LSB = ibs_pkg::ENT_RUN_LSB;
  localparam int unsigned PARITY_SIDES = 2;
  localparam int unsigned PARITY_BANKS = 4;

  bit parity_armed = 1'b0;
  int unsigned parity_target_run;
  int unsigned parity_target_pos;
  int unsigned parity_target_bit;
  int parity_flip_run = -1;
  int parity_flip_tag = -1;

  for (genvar side = 0; side < PARITY_SIDES; side++) begin : g_parity_side
    for (genvar bank = 0; bank < PARITY_BANKS; bank++) begin : g_parity_bank
      bit we;
      int unsigned waddr;

      always @(posedge clk) begin
        we = `TB_PARITY_BANK.we;
        waddr = int'(`TB_PARITY_BANK.waddr);
      end

      always @(negedge clk) begin
        if (parity_armed && we
            && int'(`TB_PARITY_BANK.g_model.mem[waddr][ENTRY_RUN_LSB+:LEVELS]) == int'(parity_target_run)
            && int'(`TB_PARITY_BANK.g_model.mem[waddr][ENTRY_POS_LSB+:ibs_pkg::ENT_POS_W]) == int'(parity_target_pos)) begin
          `TB_PARITY_BANK.g_model.mem[waddr][parity_target_bit] ^= 1'b1;
          parity_armed = 1'b0;
          parity_flip_run = int'(parity_target_run);
          parity_flip_tag = int'(parity_target_pos);
          progress($sformatf(
                   "bit %0d flipped in cell 2 side %0d bank %0d word %0d, run %0d tag %0d",
                   parity_target_bit,
                   side,
                   bank,
                   waddr,
                   parity_target_run,
                   parity_target_pos
                   ));
        end
      end
    end
  end

  localparam int unsigned ENTRY_TAG_LINE_BIT = ibs_pkg::ENT_TAG_LSB + ibs_pkg::PTAG_POS_W + 3;

  task automatic parity_flip_after(longint unsigned offset, int unsigned run, int unsigned pos,
                                   int unsigned bit_index = ENTRY_PARITY_BIT);
    addr_t out_addr = addr_t'(original_desc[191:128]);
    while (!(out_aw_seen && out_aw_top >= out_addr + 48'(offset)) && record_b_cycle < 0)
      @(negedge clk);
    if (record_b_cycle >= 0) return;
    parity_target_run = run;
    parity_target_pos = pos;
    parity_target_bit = bit_index;
    parity_armed = 1'b1;
  endtask

  `undef TB_PARITY_BANK

  // Flip data bits of the word last written to the free-line list after a
  // number of writes in this job, at the path that the staging page gives
  `define TB_POOL_FREE_RAM u_dut.u_staging.u_pool.u_list
  localparam int unsigned FREE_FLIP_LOW = 2;
  localparam int unsigned FREE_FLIP_HIGH = 9;
  localparam int unsigned FREE_LINES_PER_WORD = 3;

  bit free_list_we;
  int unsigned free_list_waddr;
  longint unsigned free_list_writes;

`ifdef TB_POOL_FREE
  always @(posedge clk) begin
    free_list_we = `TB_POOL_FREE_RAM.we;
    free_list_waddr = int'(`TB_POOL_FREE_RAM.waddr);
  end
`endif

  task automatic free_flip_after(int unsigned bits, longint unsigned writes);
`ifdef TB_POOL_FREE
    int unsigned written_word = 0;
    free_list_writes = 0;
    while (free_list_writes < writes && record_b_cycle < 0) begin
      @(negedge clk);
      // Count returned lines, three to a list word, and flip bits of the first line's codeword
      if (free_list_we) begin
        free_list_writes += FREE_LINES_PER_WORD;
        written_word = free_list_waddr;
      end
    end
    if (record_b_cycle >= 0) return;

    // Flip the word of the counted write, which landed at the last rising edge. The
    // address sampled at a later edge can name a word that is still to be written.
    `TB_POOL_FREE_RAM.g_model.mem[written_word][FREE_FLIP_LOW] ^= 1'b1;
    if (bits > 1) `TB_POOL_FREE_RAM.g_model.mem[written_word][FREE_FLIP_HIGH] ^= 1'b1;
    progress($sformatf("%0d bit(s) flipped in free-line list word %0d after %0d returned lines",
                       bits, written_word, writes));
`else
    fail_now("the free-line list path is not in this build");
`endif
  endtask

  `undef TB_POOL_FREE_RAM

  // Flip two data bits of one key slot codeword once its chunk has landed,
  // in the bank of the run and slot position
  localparam int unsigned KEY_POSITIONS = 8;
  localparam int unsigned KEY_FLIP_LOW = 5;
  localparam int unsigned KEY_FLIP_HIGH = 90;

  event key_flip_event;
  int unsigned key_flip_parity;
  int unsigned key_flip_position;
  int unsigned key_flip_word;
  pay_flip_t key_flip;
  longint key_flip_due = -1;

  for (genvar parity = 0; parity < 2; parity++) begin : g_key_flip_par
    for (genvar position = 0; position < KEY_POSITIONS; position++) begin : g_key_flip_pos
      always @(key_flip_event) begin
        if (key_flip_parity == parity && key_flip_position == position) begin
          u_dut.u_staging.u_keys.g_par[parity].g_pos[position].u_ram.g_model.mem[key_flip_word][KEY_FLIP_LOW] ^= 1'b1;
          u_dut.u_staging.u_keys.g_par[parity].g_pos[position].u_ram.g_model.mem[key_flip_word][KEY_FLIP_HIGH] ^= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && m_axi_rd_rvalid && m_axi_rd_rready && m_axi_rd_rlast && key_flip.given
        && key_flip_due < 0 && ar_addr_of_id[m_axi_rd_rid] == key_flip.addr
        && m_axi_rd_rresp == RESP_OKAY)
      key_flip_due = longint'(cycle) + PAY_FLIP_DELAY;
  end

  always @(negedge clk) begin
    if (key_flip_due >= 0 && longint'(cycle) >= key_flip_due) begin
      key_flip_parity = key_flip.run % 2;
      key_flip_position = key_flip.index % KEY_POSITIONS;
      key_flip_word = key_flip.run / 2;
      ->key_flip_event;
      progress($sformatf(
               "double-bit flip in key slot position %0d of run %0d (entry %0d)",
               key_flip_position,
               key_flip.run,
               key_flip.index
               ));
      key_flip_due   = -1;
      key_flip.given = 1'b0;
    end
  end

  // Flip two bits of a run's last-key word once the job has started, which
  // is after the table sweep and before the run's first pop
  task automatic order_flip_at_start(int unsigned run);
    while (!u_dut.job_link.start && record_b_cycle < 0) @(negedge clk);
    if (record_b_cycle >= 0) begin
      error($sformatf("the job ended before its start for the last-key flip of run %0d", run));
      return;
    end
    @(negedge clk);
    u_dut.u_integrity.u_in.u_last.g_model.mem[run][KEY_FLIP_LOW] ^= 1'b1;
    u_dut.u_integrity.u_in.u_last.g_model.mem[run][KEY_FLIP_HIGH] ^= 1'b1;
    progress($sformatf("double-bit flip in the last-key word of run %0d at the job start", run));
  endtask

  // Flip two bits of a run's fetch-state word right after the run load
  // writes it, so the run's first read request finds it uncorrectable
  localparam int unsigned STATE_FLIP_LOW = 3;
  localparam int unsigned STATE_FLIP_HIGH = 77;

  bit state_we;
  int unsigned state_waddr;

  always @(posedge clk) begin
    state_we = u_dut.u_read_sched.u_issue.u_state.we;
    state_waddr = int'(u_dut.u_read_sched.u_issue.u_state.waddr);
  end

  task automatic state_flip_at_load(int unsigned run);
    while (!u_dut.job_link.start && record_b_cycle < 0) @(negedge clk);
    do @(negedge clk); while (!(state_we && state_waddr == run) && record_b_cycle < 0);
    if (record_b_cycle >= 0) begin
      error($sformatf("the job ended before the fetch-state write of run %0d", run));
      return;
    end
    u_dut.u_read_sched.u_issue.u_state.g_model.mem[run][STATE_FLIP_LOW] ^= 1'b1;
    u_dut.u_read_sched.u_issue.u_state.g_model.mem[run][STATE_FLIP_HIGH] ^= 1'b1;
    progress($sformatf("double-bit flip in the fetch-state word of run %0d at its load", run));
  endtask

  // Raise the key bytes of the first entry of the planned output line in the
  // assembler FIFO, right after the line is written there
  localparam int unsigned OUT_LINE_DATA_LSB = 371;

  bit out_fifo_we;
  int unsigned out_fifo_waddr;
  int out_flip_run = -1;

  always @(posedge clk) begin
    out_fifo_we = u_dut.u_out_asm.u_fifo.u_ram.we;
    out_fifo_waddr = int'(u_dut.u_out_asm.u_fifo.u_ram.waddr);
  end

  // Data of one line of the model's output stream
  function automatic line_t planned_line(longint unsigned line);
    addr_t addr = addr_t'(original_desc[191:128]) + 48'(64 * line);
    if (!expect_data.exists(addr)) fail_now($sformatf("output line %0d is not in expect.hex", line));
    return expect_data[addr];
  endfunction

  task automatic out_flip_at_line(longint unsigned line, int unsigned first_byte,
                                  int unsigned count);
    line_t data = planned_line(line);
    int unsigned slot;
    forever begin
      @(negedge clk);
      if (record_b_cycle >= 0) return;
      if (!out_fifo_we) continue;
      slot = out_fifo_waddr;
      if (u_dut.u_out_asm.u_fifo.u_ram.g_model.mem[slot][OUT_LINE_DATA_LSB+:512] === data) break;
    end
    for (int unsigned k = first_byte; k < first_byte + count; k++)
      u_dut.u_out_asm.u_fifo.u_ram.g_model.mem[slot][OUT_LINE_DATA_LSB+8*k+:8] = 8'hFF;
    out_flip_run = 1;
    progress($sformatf("key bytes raised in output line %0d (assembler FIFO slot %0d)", line, slot));
  endtask

  // Flip two key bits of one group assembly buffer word in the cycle of the
  // chunk event of its lane. The tile is counted over every run-formation job
  // since the simulation start, because a resume may place its first tile in
  // either half. Every lane takes one chunk per full tile.
  localparam int unsigned GAB_BANKS = 4;
  localparam int unsigned GAB_SLOTS = 64;
  localparam int unsigned TILE_GROUPS = 512;
  localparam int unsigned GAB_FLIP_LOW = 5;
  localparam int unsigned GAB_FLIP_HIGH = 77;

  bit gab_flip_armed = 1'b0;
  int unsigned gab_flip_tile;
  int unsigned gab_flip_group;
  int unsigned gab_flip_row;
  int unsigned gab_flip_slot;
  int unsigned gab_flip_seen = 0;
  int unsigned gab_flip_word;
  event gab_flip_event;

  // Optional placement check: the job (submission slot) that must take the
  // flip and the normalized key of the planned entry
  bit gab_check_given = 1'b0;
  int unsigned gab_check_slot;
  logic [131:0] gab_check_key;
  int unsigned desc_fetches = 0;

  always @(posedge clk) begin
    if (rst_n && m_axi_rd_arvalid && m_axi_rd_arready && m_axi_rd_araddr >= sq_base
        && m_axi_rd_araddr < sq_base + 48'(64 << sq_size))
      desc_fetches++;
  end

  for (genvar bank = 0; bank < GAB_BANKS; bank++) begin : g_gab_flip
    always @(gab_flip_event) begin
      if (gab_flip_slot == bank && gab_check_given) begin
        logic [131:0] held_key;
        held_key = u_dut.u_run_former.u_gab.g_bank[bank].u_ram.g_model.mem[gab_flip_word][131:0];
        if (held_key !== gab_check_key)
          error($sformatf(
                "group assembly word %0d holds key %h, the planned entry has %h",
                gab_flip_word,
                held_key,
                gab_check_key
                ));
        if (desc_fetches != gab_check_slot + 1)
          error($sformatf(
                "group assembly flip after %0d descriptor fetches, planned for the job in slot %0d",
                desc_fetches,
                gab_check_slot
                ));
      end
      if (gab_flip_slot == bank) begin
        u_dut.u_run_former.u_gab.g_bank[bank].u_ram.g_model.mem[gab_flip_word][GAB_FLIP_LOW] ^= 1'b1;
        u_dut.u_run_former.u_gab.g_bank[bank].u_ram.g_model.mem[gab_flip_word][GAB_FLIP_HIGH] ^= 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    int unsigned lane;
    lane = 4 * gab_flip_group + gab_flip_row;
    if (rst_n && gab_flip_armed && u_dut.rf_link.chunk_valid
        && int'(u_dut.rf_link.chunk_run) % (1 << (LEVELS - 1)) == lane) begin
      if (gab_flip_seen == gab_flip_tile) begin
        gab_flip_word = 4 * ((gab_flip_tile * TILE_GROUPS + gab_flip_group) % GAB_SLOTS) + lane % 4;
        ->gab_flip_event;
        gab_flip_armed = 1'b0;
        progress($sformatf(
                 "double-bit flip in group assembly bank %0d word %0d (tile %0d, entry %0d)",
                 gab_flip_slot,
                 gab_flip_word,
                 gab_flip_tile,
                 16 * gab_flip_group + 4 * gab_flip_row + gab_flip_slot
                 ));
      end
      gab_flip_seen++;
    end
  end

  // Lower the entry count of one closed burst in the write manager's burst queue, right
  // after it is written, so the job ends with fewer entries out than in. The line FIFOs
  // carry SECDED, so a changed count there would be corrected.
  localparam int unsigned BURST_COUNT_LSB = 66;

  bit burst_queue_push;
  int unsigned burst_queue_slot;

  always @(posedge clk) begin
    burst_queue_push = u_dut.u_write_mgr.u_bursts.push;
    burst_queue_slot = int'(u_dut.u_write_mgr.u_bursts.wr_ptr);
  end

  task automatic count_flip_after(longint unsigned offset);
    addr_t out_addr = addr_t'(original_desc[191:128]);
    logic [4:0] count;
    while (!(out_aw_seen && out_aw_top >= out_addr + 48'(offset)) && record_b_cycle < 0)
      @(negedge clk);
    forever begin
      @(negedge clk);
      if (record_b_cycle >= 0) begin
        error("no closed burst to lower its count");
        return;
      end
      if (!burst_queue_push) continue;
      count = u_dut.u_write_mgr.u_bursts.mem[burst_queue_slot][BURST_COUNT_LSB+:5];
      if (count == 0) continue;
      u_dut.u_write_mgr.u_bursts.mem[burst_queue_slot][BURST_COUNT_LSB+:5] = count - 5'd1;
      progress($sformatf(
               "entry count of closed burst in queue slot %0d lowered from %0d",
               burst_queue_slot,
               count
               ));
      return;
    end
  endtask

  // Flip one or two adjacent data bits of the planned output line in the
  // integrity checker's output FIFO or the write manager's data FIFO
  `define TB_CHECKED_FIFO_RAM u_dut.u_integrity.u_fifo.u_fifo.u_ram
  `define TB_WRITE_FIFO_RAM u_dut.u_write_mgr.u_data.u_fifo.u_ram
  localparam int unsigned CHECKED_LINE_DATA_LSB = 435;
  localparam int unsigned WRITE_LINE_DATA_LSB = 106;
  localparam int unsigned OUT_ECC_FLIP_BIT = 100;

  int out_ecc_hit = -1;

  // Find the line by its data in a word that changed since the last falling
  // edge, so a copy left in the RAM by an earlier job is never taken. A copy at
  // another bit position than the one expected is an error, and is still used.
  task automatic out_ecc_at_line(string fifo, longint unsigned line, int unsigned bits);
    line_t data = planned_line(line);
    int unsigned lsb = (fifo == "checked") ? CHECKED_LINE_DATA_LSB : WRITE_LINE_DATA_LSB;
    int unsigned slots = (fifo == "checked") ? $size(`TB_CHECKED_FIFO_RAM.g_model.mem)
        : $size(`TB_WRITE_FIFO_RAM.g_model.mem);
    int unsigned width = (fifo == "checked") ? $bits(`TB_CHECKED_FIFO_RAM.g_model.mem[0])
        : $bits(`TB_WRITE_FIFO_RAM.g_model.mem[0]);
    logic [1023:0] seen[int];
    logic [1023:0] word;
    int found = -1;
    int unsigned slot;
    for (int unsigned index = 0; index < slots; index++) begin
      seen[index] = (fifo == "checked") ? 1024'(`TB_CHECKED_FIFO_RAM.g_model.mem[index])
          : 1024'(`TB_WRITE_FIFO_RAM.g_model.mem[index]);
    end
    while (found < 0) begin
      @(negedge clk);
      if (record_b_cycle >= 0) return;
      for (int unsigned index = 0; index < slots && found < 0; index++) begin
        word = (fifo == "checked") ? 1024'(`TB_CHECKED_FIFO_RAM.g_model.mem[index])
            : 1024'(`TB_WRITE_FIFO_RAM.g_model.mem[index]);
        if (word === seen[index]) continue;
        seen[index] = word;
        for (int unsigned position = 0; position + 512 <= width; position++) begin
          if (word[position+:512] === data) begin
            found = int'(position);
            slot = index;
            break;
          end
        end
      end
    end
    if (found != int'(lsb))
      error($sformatf(
            "output line %0d found at bit %0d of the %s FIFO word, expected at bit %0d",
            line,
            found,
            fifo,
            lsb
            ));
    lsb = found;

    for (int unsigned k = 0; k < bits; k++) begin
      if (fifo == "checked") `TB_CHECKED_FIFO_RAM.g_model.mem[slot][lsb+OUT_ECC_FLIP_BIT+k] ^= 1'b1;
      else `TB_WRITE_FIFO_RAM.g_model.mem[slot][lsb+OUT_ECC_FLIP_BIT+k] ^= 1'b1;
    end
    out_ecc_hit = int'(line);
    progress($sformatf(
             "%0d-bit flip in output line %0d (%s FIFO slot %0d, word bit %0d)",
             bits,
             line,
             fifo,
             slot,
             lsb + OUT_ECC_FLIP_BIT
             ));
  endtask

  `undef TB_CHECKED_FIFO_RAM
  `undef TB_WRITE_FIFO_RAM

  // Follow output W beats to their addresses, to check the strobes after an
  // uncorrectable data FIFO word
  addr_t w_burst_addr[$];
  bit w_burst_record[$];
  int unsigned w_beat = 0;
  addr_t out_ecc_addr;
  bit out_ecc_watch = 1'b0;
  longint out_ecc_beat_cycle = -1;
  int unsigned out_ecc_strobed = 0;
  int unsigned out_ecc_late_aws = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_burst_addr.delete();
      w_burst_record.delete();
      w_beat = 0;
    end else begin
      if (m_axi_wr_awvalid && m_axi_wr_awready) begin
        w_burst_addr.push_back(m_axi_wr_awaddr);
        w_burst_record.push_back(u_dut.u_write_mgr.aw_record);
        if (out_ecc_watch && out_ecc_beat_cycle >= 0 && !u_dut.u_write_mgr.aw_record)
          out_ecc_late_aws++;
      end
      if (m_axi_wr_wvalid && m_axi_wr_wready && w_burst_addr.size() > 0) begin
        addr_t beat_addr;
        beat_addr = w_burst_addr[0] + 48'(64 * w_beat);
        if (out_ecc_watch && !w_burst_record[0]) begin
          if (beat_addr == out_ecc_addr) out_ecc_beat_cycle = longint'(cycle);
          if (out_ecc_beat_cycle >= 0 && m_axi_wr_wstrb != '0) out_ecc_strobed++;
        end
        w_beat++;
        if (m_axi_wr_wlast) begin
          void'(w_burst_addr.pop_front());
          void'(w_burst_record.pop_front());
          w_beat = 0;
        end
      end
    end
  end

  // Check the output of a job that ended on an uncorrectable output FIFO word
  function automatic void check_out_ecc(int attempt, string fifo, longint unsigned line,
                                        record_t record);
    addr_t out_addr = addr_t'(original_desc[191:128]);
    longint unsigned burst_offset = 64 * line / 256 * 256;
    longint unsigned committed_bytes = record.out_count * entry_bytes_of_job();
    if (committed_bytes > burst_offset)
      error($sformatf(
            "job %0d: %0d entries committed, past the burst at offset %0d that holds line %0d",
            attempt,
            record.out_count,
            burst_offset,
            line
            ));
    if (fifo == "checked") begin
      if (out_aw_seen && out_aw_top >= out_addr + 48'(burst_offset))
        error($sformatf(
              "job %0d: output AW at %h issued, the burst of the bad line starts at %h",
              attempt,
              out_aw_top,
              out_addr + 48'(burst_offset)
              ));
    end else begin
      if (out_ecc_beat_cycle < 0)
        error($sformatf("job %0d: the beat of output line %0d was never sent", attempt, line));
      if (out_ecc_strobed != 0)
        error($sformatf(
              "job %0d: %0d output beats with WSTRB set from the failing beat on",
              attempt,
              out_ecc_strobed
              ));
      if (out_ecc_late_aws != 0)
        error($sformatf(
              "job %0d: %0d output AWs after the failing beat", attempt, out_ecc_late_aws));
    end
    progress($sformatf(
             "job %0d: %0d entries committed before the burst at offset %0d, failing beat in cycle %0d",
             attempt,
             record.out_count,
             burst_offset,
             out_ecc_beat_cycle
             ));
  endfunction

  // Read CKPT_INFO while a resume loads its checkpoint and once it runs
  localparam int unsigned LOAD_BURSTS = CKPT_BYTES / 256;

  task automatic check_info_during_job(int attempt, bit resumed);
    logic [31:0] info;
    int unsigned reads = 0;
    if (resumed) begin
      while (load_ars == 0 && record_b_cycle < 0) @(negedge clk);
      while (load_ars < LOAD_BURSTS && record_b_cycle < 0) begin
        csr_read(REG_CKPT_INFO, info);
        reads++;
        if (info[2] !== 1'b1 || info[1:0] !== 2'b00 || info[3] !== 1'b0)
          error($sformatf(
                "job %0d: CKPT_INFO 0x%h after %0d checkpoint reads, expected LOADING alone",
                attempt,
                info,
                load_ars
                ));
      end
      if (reads < 2)
        error($sformatf("job %0d: CKPT_INFO read only %0d times during the load", attempt, reads));
    end
    while (!out_aw_seen && record_b_cycle < 0) @(negedge clk);
    csr_read(REG_CKPT_INFO, info);
    if (info !== 32'h0)
      error($sformatf("job %0d: CKPT_INFO 0x%h after the first output AW, expected 0", attempt, info
            ));
    progress(
        $sformatf(
        "job %0d: CKPT_INFO read %0d times during the load, 0x%h once running", attempt, reads, info
        ));
  endtask

  // Hold the B of one output burst past its time-out, then release it while the
  // stopped job writes its checkpoint or once the next job has issued an output AW
  localparam int unsigned LATE_B_CKPT_BURSTS = 4;
  localparam logic [11:0] REG_WR_STRAY_COUNT = 12'h12C;

  bit late_b_next_given = 1'b0;
  addr_t late_b_next_addr;
  longint late_b_release = -1;
  int unsigned late_b_released = 0;

  task automatic late_b_in_drain(addr_t addr);
    longint limit = longint'(timeout_default ? TIMEOUT_RESET : timeout_value);
    while (!u_wr_mem.b_late_aw_cycle.exists(addr) && record_b_cycle < 0) @(negedge clk);
    if (record_b_cycle >= 0) return;
    limit += u_wr_mem.b_late_aw_cycle[addr];
    while ((longint'(cycle) <= limit || ckpt_aws < LATE_B_CKPT_BURSTS) && record_b_cycle < 0)
      @(negedge clk);
    if (record_b_cycle >= 0) return;
    if (!u_wr_mem.release_b(addr)) return;
    late_b_release = longint'(cycle);
    late_b_released++;
    progress($sformatf(
             "late B for %h released %0d cycles after its AW, %0d checkpoint bursts issued",
             addr,
             late_b_release - u_wr_mem.b_late_aw_cycle[addr],
             ckpt_aws
             ));
  endtask

  // Output AWs are told by address, because the AWID of output bursts can
  // change once an ID is retired
  bit out_area_aw_seen = 1'b0;

  always @(posedge clk) begin
    addr_t out_addr;
    out_addr = addr_t'(original_desc[191:128]);
    if (rst_n && m_axi_wr_awvalid && m_axi_wr_awready && m_axi_wr_awaddr >= out_addr
        && m_axi_wr_awaddr < out_addr + 48'(total_out_count * entry_bytes_of_job()))
      out_area_aw_seen = 1'b1;
  end

  task automatic late_b_in_next(addr_t addr);
    out_area_aw_seen = 1'b0;
    while (!out_area_aw_seen && record_b_cycle < 0) @(negedge clk);
    if (record_b_cycle >= 0) return;
    if (!u_wr_mem.release_b(addr)) return;
    late_b_release = longint'(cycle);
    late_b_released++;
    progress($sformatf("late B for %h released after the first output AW of the next job", addr));
  endtask

  // Check that a late B went out where the plan put it and was counted
  task automatic check_late_b(int attempt, ckpt_attempt_t plan);
    addr_t addr;
    bit due = 1'b0;
    if (late_b_next_given) begin
      addr = late_b_next_addr;
      due = 1'b1;
      late_b_next_given = 1'b0;
    end
    foreach (plan.arms[i]) begin
      if (plan.arms[i].kind != "wr_late") continue;
      if (plan.arms[i].value == 0) begin
        addr = plan.arms[i].addr;
        due  = 1'b1;
      end else begin
        late_b_next_given = 1'b1;
        late_b_next_addr  = plan.arms[i].addr;
        if (u_wr_mem.b_late_sent_cycle.exists(plan.arms[i].addr))
          error($sformatf("job %0d: the B held for the next job went out early", attempt));
      end
    end
    if (due) begin
      if (late_b_release < 0)
        error($sformatf("job %0d: the held B for %h was never released", attempt, addr));
      else if (!u_wr_mem.b_late_sent_cycle.exists(addr)
               || u_wr_mem.b_late_sent_cycle[addr] >= record_b_cycle)
        error($sformatf("job %0d: the late B for %h did not go out before the record", attempt, addr));
      // B responses queued behind the late one on its ID are strays too, which
      // only the write ID follower counts
      if (!write_ids_on())
        csr_expect(REG_WR_STRAY_COUNT, late_b_released, "WR_STRAY after the late B");
      else if (write_ids_strays() < late_b_released)
        error($sformatf("job %0d: %0d stray B responses seen, %0d late B released", attempt,
                        write_ids_strays(), late_b_released));
    end
    late_b_release = -1;
  endtask

  // Check that nothing from a burst whose B came late was committed
  function automatic void check_late_b_commit(int attempt, ckpt_attempt_t plan, record_t record);
    addr_t out_addr = addr_t'(original_desc[191:128]);
    foreach (plan.arms[i]) begin
      if (plan.arms[i].kind != "wr_late") continue;
      if (record.out_count * entry_bytes_of_job() > 64'(plan.arms[i].addr - out_addr))
        error($sformatf(
              "job %0d: %0d entries committed, past the burst at %h whose B came late",
              attempt,
              record.out_count,
              plan.arms[i].addr
              ));
    end
  endfunction

  // Take one plan line from job.txt, or return 0 for a key that is not a plan key
  function automatic bit ckpt_parse(token_q tokens, string line);
    string key = tokens[0];
    int unsigned number;
    case (key)
      "ckpt_attempts": begin
        need_args(tokens, 1, line);
        ckpt_attempt_count = 32'(parse_num(tokens[1], 1'b0, key));
        ckpt_mode = 1'b1;
        return 1'b1;
      end
      "ckpt_totals": begin
        need_args(tokens, 4, line);
        total_out_count = parse_num(tokens[1], 1'b0, key);
        total_out_sum = parse_num(tokens[2], 1'b1, key);
        total_in_count = parse_num(tokens[3], 1'b0, key);
        total_in_sum = parse_num(tokens[4], 1'b1, key);
        return 1'b1;
      end
      "ckpt_start": begin
        need_args(tokens, 1, line);
        start_given = 1'b1;
        start_area  = 48'(parse_num(tokens[1], 1'b1, key));
        return 1'b1;
      end
      "rf_gab_flip": begin
        need_args(tokens, 4, line);
        gab_flip_tile  = 32'(parse_num(tokens[1], 1'b0, key));
        gab_flip_group = 32'(parse_num(tokens[2], 1'b0, key));
        gab_flip_row   = 32'(parse_num(tokens[3], 1'b0, key));
        gab_flip_slot  = 32'(parse_num(tokens[4], 1'b0, key));
        if (gab_flip_row >= 4 || gab_flip_slot >= 4)
          fail_now("job.txt: 'rf_gab_flip' row and slot must be below 4");
        gab_flip_armed = 1'b1;
        return 1'b1;
      end
      "rf_gab_check": begin
        need_args(tokens, 2, line);
        gab_check_slot = 32'(parse_num(tokens[1], 1'b0, key));
        gab_check_key = 132'(parse_hex(tokens[2], key));
        gab_check_given = 1'b1;
        return 1'b1;
      end
      "rd_corrupt": begin
        need_args(tokens, 2, line);
        rd_corrupt_byte[48'(parse_num(tokens[1], 1'b1, key))] =
            32'(parse_num(tokens[2], 1'b0, key));
        return 1'b1;
      end
      default: ;
    endcase
    if (key.len() < 5 || key.substr(0, 4) != "ckpt_") return 1'b0;
    if (tokens.size() < 2) fail_now($sformatf("job.txt: '%s' needs an attempt number", key));
    number = 32'(parse_num(tokens[1], 1'b0, key));
    case (key)
      "ckpt_stop": begin
        ckpt_stop_t stop;
        need_args(tokens, 4, line);
        stop.kind = tokens[2];
        stop.trigger = tokens[3];
        stop.value = parse_num(tokens[4], 1'b0, key);
        if (stop.kind != "abort" && stop.kind != "preempt" && stop.kind != "both"
            && stop.kind != "reset")
          fail_now($sformatf("job.txt: unknown stop '%s'", stop.kind));
        ckpt_plan[number].stops.push_back(stop);
      end
      "ckpt_poke": begin
        ckpt_poke_t poke;
        need_args(tokens, 3, line);
        poke.addr = 48'(parse_num(tokens[2], 1'b1, key));
        poke.mask = 8'(parse_num(tokens[3], 1'b1, key));
        ckpt_plan[number].pokes.push_back(poke);
      end
      "ckpt_flip": begin
        ckpt_flip_t flip;
        need_args(tokens, 3, line);
        flip.offset = 32'(parse_num(tokens[2], 1'b1, key));
        flip.mask   = 8'(parse_num(tokens[3], 1'b1, key));
        ckpt_plan[number].flips.push_back(flip);
      end
      "ckpt_arm": begin
        ckpt_arm_t arm;
        if (tokens.size() != 4 && tokens.size() != 5)
          fail_now("job.txt: 'ckpt_arm' takes an attempt, a fault, an address and a value");
        arm.kind = tokens[2];

        // Place a fault relative to the checkpoint that the job loads
        arm.in_load = tokens[3].len() > 5 && tokens[3].substr(0, 4) == "load+";
        if (arm.in_load)
          arm.addr = 48'(parse_num(tokens[3].substr(5, tokens[3].len() - 1), 1'b1, key));
        else arm.addr = 48'(parse_num(tokens[3], 1'b1, key));
        arm.value = (tokens.size() == 5) ? 32'(parse_num(tokens[4], 1'b0, key)) : 0;
        ckpt_plan[number].arms.push_back(arm);
      end
      "ckpt_pay_flip": begin
        need_args(tokens, 4, line);
        ckpt_plan[number].pay_flip.given = 1'b1;
        ckpt_plan[number].pay_flip.addr  = 48'(parse_num(tokens[2], 1'b1, key));
        ckpt_plan[number].pay_flip.run   = 32'(parse_num(tokens[3], 1'b0, key));
        ckpt_plan[number].pay_flip.index = 32'(parse_num(tokens[4], 1'b0, key));
      end
      "ckpt_table_flip": begin
        need_args(tokens, 3, line);
        if (tokens[2] != "committed" && tokens[2] != "arrived")
          fail_now($sformatf("job.txt: unknown count table '%s'", tokens[2]));
        ckpt_plan[number].table_flip.given = 1'b1;
        ckpt_plan[number].table_flip.arrived = tokens[2] == "arrived";
        ckpt_plan[number].table_flip.run = 32'(parse_num(tokens[3], 1'b0, key));
      end
      "ckpt_fresh": begin
        need_args(tokens, 1, line);
        ckpt_plan[number].fresh = 1'b1;
      end
      "ckpt_scrub": begin
        need_args(tokens, 1, line);
        ckpt_plan[number].scrub = 1'b1;
      end
      "ckpt_write_stop": begin
        need_args(tokens, 2, line);
        ckpt_plan[number].write_stop_given = 1'b1;
        ckpt_plan[number].write_stop_at = parse_num(tokens[2], 1'b0, key);
        if (ckpt_plan[number].write_stop_at % 256 != 0)
          fail_now("job.txt: 'ckpt_write_stop' names the offset of an output burst");
      end
      "ckpt_queue_flip": begin
        need_args(tokens, 2, line);
        ckpt_plan[number].queue_flip = 32'(parse_num(tokens[2], 1'b0, key));
        if (ckpt_plan[number].queue_flip == 0)
          fail_now("job.txt: 'ckpt_queue_flip' needs at least one held burst");
      end
      "ckpt_key_flip": begin
        need_args(tokens, 4, line);
        ckpt_plan[number].key_flip.given = 1'b1;
        ckpt_plan[number].key_flip.addr  = 48'(parse_num(tokens[2], 1'b1, key));
        ckpt_plan[number].key_flip.run   = 32'(parse_num(tokens[3], 1'b0, key));
        ckpt_plan[number].key_flip.index = 32'(parse_num(tokens[4], 1'b0, key));
      end
      "ckpt_order_flip": begin
        need_args(tokens, 2, line);
        ckpt_plan[number].order_flip_given = 1'b1;
        ckpt_plan[number].order_flip_run   = 32'(parse_num(tokens[2], 1'b0, key));
      end
      "ckpt_state_flip": begin
        need_args(tokens, 2, line);
        ckpt_plan[number].state_flip_given = 1'b1;
        ckpt_plan[number].state_flip_run   = 32'(parse_num(tokens[2], 1'b0, key));
      end
      "ckpt_count_flip": begin
        need_args(tokens, 2, line);
        ckpt_plan[number].count_flip_given = 1'b1;
        ckpt_plan[number].count_flip_at = parse_num(tokens[2], 1'b0, key);
      end
      "ckpt_out_flip": begin
        need_args(tokens, 4, line);
        ckpt_plan[number].out_flip_given = 1'b1;
        ckpt_plan[number].out_flip_line = parse_num(tokens[2], 1'b0, key);
        ckpt_plan[number].out_flip_byte = 32'(parse_num(tokens[3], 1'b0, key));
        ckpt_plan[number].out_flip_count = 32'(parse_num(tokens[4], 1'b0, key));
      end
      "ckpt_out_ecc": begin
        need_args(tokens, 4, line);
        if (tokens[2] != "checked" && tokens[2] != "write")
          fail_now($sformatf("job.txt: unknown output FIFO '%s'", tokens[2]));
        ckpt_plan[number].out_ecc_given = 1'b1;
        ckpt_plan[number].out_ecc_fifo = tokens[2];
        ckpt_plan[number].out_ecc_line = parse_num(tokens[3], 1'b0, key);
        ckpt_plan[number].out_ecc_bits = 32'(parse_num(tokens[4], 1'b0, key));
        if (ckpt_plan[number].out_ecc_bits < 1 || ckpt_plan[number].out_ecc_bits > 2)
          fail_now("job.txt: 'ckpt_out_ecc' flips one or two bits");
      end
      "ckpt_offset_flip": begin
        need_args(tokens, 4, line);
        ckpt_plan[number].offset_flip_bits = 32'(parse_num(tokens[2], 1'b0, key));
        ckpt_plan[number].offset_flip_run = 32'(parse_num(tokens[3], 1'b0, key));
        ckpt_plan[number].offset_flip_at = parse_num(tokens[4], 1'b0, key);
        if (ckpt_plan[number].offset_flip_bits < 1 || ckpt_plan[number].offset_flip_bits > 2)
          fail_now("job.txt: 'ckpt_offset_flip' flips one or two bits");
      end
      "ckpt_parity_flip": begin
        need_args(tokens, 4, line);
        ckpt_plan[number].parity_flip_given = 1'b1;
        ckpt_plan[number].parity_flip_at = parse_num(tokens[2], 1'b0, key);
        ckpt_plan[number].parity_flip_target = 32'(parse_num(tokens[3], 1'b0, key));
        ckpt_plan[number].parity_flip_pos = 32'(parse_num(tokens[4], 1'b0, key));
      end
      "ckpt_tag_flip": begin
        need_args(tokens, 4, line);
        ckpt_plan[number].tag_flip_given = 1'b1;
        ckpt_plan[number].tag_flip_at = parse_num(tokens[2], 1'b0, key);
        ckpt_plan[number].tag_flip_target = 32'(parse_num(tokens[3], 1'b0, key));
        ckpt_plan[number].tag_flip_pos = 32'(parse_num(tokens[4], 1'b0, key));
      end
      "ckpt_free_flip": begin
        need_args(tokens, 3, line);
`ifndef TB_POOL_FREE
        fail_now("ckpt_free_flip needs the free-line list path, build with TB_POOL_FREE=1");
`endif
        ckpt_plan[number].free_flip_bits = 32'(parse_num(tokens[2], 1'b0, key));
        ckpt_plan[number].free_flip_after = parse_num(tokens[3], 1'b0, key);
      end
      "ckpt_tree_flip": begin
        need_args(tokens, 3, line);
        ckpt_plan[number].tree_flip_given = 1'b1;
        ckpt_plan[number].tree_flip_at = parse_num(tokens[2], 1'b0, key);
        ckpt_plan[number].tree_flip_target = 32'(parse_num(tokens[3], 1'b0, key));
        if (ckpt_plan[number].tree_flip_target % 2 != 0)
          fail_now("job.txt: 'ckpt_tree_flip' names the even run of a leaf pair");
      end
      "ckpt_stop_reads": begin
        need_args(tokens, 2, line);
        ckpt_plan[number].stop_reads = 32'(parse_num(tokens[2], 1'b0, key));
      end
      "ckpt_info": begin
        need_args(tokens, 1, line);
        ckpt_plan[number].info = 1'b1;
      end
      "ckpt_reset_after": begin
        need_args(tokens, 1, line);
        ckpt_plan[number].reset_after = 1'b1;
      end
      "ckpt_budget": begin
        need_args(tokens, 1, line);
        ckpt_plan[number].budget = 1'b1;
      end
      "ckpt_lost": begin
        need_args(tokens, 2, line);
        case (tokens[2])
          "ckpt": ckpt_plan[number].lost_ckpt = 1'b1;
          "error": ckpt_plan[number].lost_error = 1'b1;
          "done": ckpt_plan[number].lost_done = 1'b1;
          default: fail_now($sformatf("job.txt: unknown lost write '%s'", tokens[2]));
        endcase
      end
      "ckpt_counts": begin
        need_args(tokens, 3, line);
        ckpt_plan[number].counts_given = 1'b1;
        ckpt_plan[number].counts_out = parse_num(tokens[2], 1'b0, key);
        ckpt_plan[number].counts_in_all = parse_num(tokens[3], 1'b0, key) != 0;
      end
      "ckpt_expect": begin
        ckpt_expect_t outcome;
        need_args(tokens, 7, line);
        outcome.given = 1'b1;
        outcome.status = 32'(parse_num(tokens[2], 1'b0, key));
        outcome.unit = 32'(parse_num(tokens[3], 1'b0, key));
        outcome.code = 32'(parse_num(tokens[4], 1'b0, key));
        outcome.run = 32'(parse_num(tokens[5], 1'b0, key));
        outcome.offset = 32'(parse_num(tokens[6], 1'b0, key));
        outcome.flags = 32'(parse_num(tokens[7], 1'b0, key));
        ckpt_plan[number].outcome = outcome;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Load order.txt, the uninterrupted output order
  function automatic void ckpt_load_order();
    string path = {case_dir, "/order.txt"};
    string line;
    int fd = $fopen(path, "r");
    if (fd == 0) fail_now($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    )) begin
      token_q tokens = split(line);
      if (tokens.size() == 0) continue;
      if (tokens[0] == "length" && tokens.size() == 3) begin
        int unsigned run = 32'(parse_num(tokens[1], 1'b0, "order.txt"));
        run_length[run] = 32'(parse_num(tokens[2], 1'b0, "order.txt"));
        run_crc[run] = {};
      end else if (tokens[0] == "entry" && tokens.size() == 5) begin
        int unsigned run = 32'(parse_num(tokens[1], 1'b0, "order.txt"));
        int unsigned index = 32'(parse_num(tokens[2], 1'b0, "order.txt"));
        logic [63:0] crc = 64'(parse_num(tokens[3], 1'b1, "order.txt"));
        if (!run_length.exists(run) || index != run_crc[run].size())
          fail_now($sformatf("order.txt: entry %0d of run %0d out of order", index, run));
        run_crc[run].push_back(crc);
        order_run.push_back(run);
        order_crc.push_back(crc);
        order_key.push_back(132'(parse_hex(tokens[4], "order.txt key")));
      end else if (tokens[0] == "corrupt" && tokens.size() == 4) begin
        corrupt_given = 1'b1;
        corrupt_run   = 32'(parse_num(tokens[1], 1'b0, "order.txt"));
        corrupt_index = 32'(parse_num(tokens[2], 1'b0, "order.txt"));
        corrupt_crc   = 64'(parse_num(tokens[3], 1'b1, "order.txt"));
      end else begin
        fail_now($sformatf("order.txt: bad line '%s'", line));
      end
    end
    $fclose(fd);
    if (64'(order_run.size()) != total_out_count)
      fail_now($sformatf(
               "order.txt holds %0d entries, ckpt_totals %0d", order_run.size(), total_out_count));
    foreach (expect_lines[i]) expect_data[expect_lines[i].addr] = expect_lines[i].data;
    original_desc = mem_read(start_given ? start_area : sq_base);
    progress($sformatf(
             "loaded the output order: %0d entries of %0d runs", order_run.size(), run_length.size()
             ));
  endfunction

  // Read little-endian fields from memory
  function automatic logic [63:0] mem_field(addr_t addr, int unsigned bytes);
    logic [63:0] value = '0;
    for (int i = bytes - 1; i >= 0; i--) value = {value[55:0], mem_byte(addr + 48'(i))};
    return value;
  endfunction

  function automatic record_t read_record(addr_t addr);
    record_t record;
    record.tag = 16'(mem_field(addr, 2));
    record.opcode = mem_byte(addr + 48'h02);
    record.status = mem_byte(addr + 48'h03);
    record.unit = mem_byte(addr + 48'h04);
    record.code = mem_byte(addr + 48'h05);
    record.flags = mem_byte(addr + 48'h06);
    record.run = 32'(mem_field(addr + 48'h08, 4));
    record.offset = 32'(mem_field(addr + 48'h0C, 4));
    record.out_count = mem_field(addr + 48'h10, 8);
    record.out_sum = mem_field(addr + 48'h18, 8);
    record.in_count = mem_field(addr + 48'h20, 8);
    record.in_sum = mem_field(addr + 48'h28, 8);
    return record;
  endfunction

  function automatic string record_text(record_t record);
    return $sformatf(
        "tag 0x%04h opcode %0d status %0d unit %0d code 0x%02h flags %0d run %0d offset %0d out %0d/%h in %0d/%h",
        record.tag,
        record.opcode,
        record.status,
        record.unit,
        record.code,
        record.flags,
        record.run,
        record.offset,
        record.out_count,
        record.out_sum,
        record.in_count,
        record.in_sum
    );
  endfunction

  function automatic int unsigned entry_bytes_of_job();
    return (original_desc[15:8] == 8'd0) ? 16 : (original_desc[15:8] == 8'd1) ? 32 : 64;
  endfunction

  // Check a checkpoint against the uninterrupted order
  function automatic void check_checkpoint(addr_t area, int attempt, bit cleared);
    line_t copy = mem_read(area);
    logic [31:0] magic = 32'(mem_field(area + 48'h40, 4));
    logic [31:0] flags = 32'(mem_field(area + 48'h44, 4));
    logic [63:0] out_count = mem_field(area + 48'h48, 8);
    logic [63:0] out_sum = mem_field(area + 48'h50, 8);
    logic [63:0] in_count = mem_field(area + 48'h58, 8);
    logic [63:0] in_sum = mem_field(area + 48'h60, 8);
    logic [31:0] last_run = 32'(mem_field(area + 48'h68, 4));
    logic [31:0] tiles_done = 32'(mem_field(area + 48'h6C, 4));
    logic [255:0] last_key = '0;
    int unsigned num_runs = 32'(original_desc[47:32]);
    int unsigned entry_bytes = entry_bytes_of_job();
    logic [63:0] committed_sum = '0;
    logic [63:0] arrived_sum = '0;
    logic [63:0] expect_out_sum = '0;
    logic [63:0] expect_in_sum = '0;
    int unsigned prefix[int];
    int unsigned problems = errors;
    string where = $sformatf("checkpoint of job %0d at %h", attempt, area);

    for (int i = 31; i >= 0; i--) last_key = {last_key[247:0], mem_byte(area + 48'h70 + 48'(i))};
    if (copy !== original_desc) error($sformatf("%s: descriptor copy differs", where));
    if (magic !== CKPT_MAGIC) error($sformatf("%s: magic 0x%08h", where, magic));
    if (tiles_done !== 0) error($sformatf("%s: tiles_done %0d in a merge", where, tiles_done));
    for (int i = 'h90; i < 'h100; i++) begin
      if (mem_byte(area + 48'(i)) !== 8'd0) begin
        error($sformatf("%s: reserved byte 0x%03h not 0", where, i));
        break;
      end
    end

    // A failed job-end check leaves nothing committed and nothing counted
    if (cleared) begin
      if (flags !== 32'd1 || out_count !== 0 || out_sum !== 0 || in_count !== 0 || in_sum !== 0
          || last_run !== 0 || last_key !== 0)
        error($sformatf("%s: header not cleared after a failed job-end check", where));
      for (int run = 0; run < int'(CKPT_RUNS); run++) begin
        if (mem_field(
                area + 48'h100 + 48'(4 * run), 4
            ) !== 0 || mem_field(
                area + 48'h100 + 48'(4 * (CKPT_RUNS + run)), 4
            ) !== 0) begin
          error($sformatf("%s: run %0d has a count after a failed job-end check", where, run));
          break;
        end
      end
      progress($sformatf("%s: cleared checkpoint checked", where));
      return;
    end

    if (flags !== {30'd0, out_count != 0, 1'b1})
      error($sformatf("%s: flags 0x%h with out_count %0d", where, flags, out_count));
    if (out_count > total_out_count) begin
      error($sformatf(
            "%s: out_count %0d above the job's %0d entries", where, out_count, total_out_count));
      return;
    end

    // Committed counts must be the prefix of the uninterrupted order
    for (int n = 0; n < int'(out_count); n++) begin
      if (prefix.exists(order_run[n])) prefix[order_run[n]]++;
      else prefix[order_run[n]] = 1;
      expect_out_sum += order_crc[n];
    end
    if (out_count > 0) begin
      if (last_run !== order_run[out_count-1] || last_key !== 256'(order_key[out_count-1]))
        error($sformatf(
              "%s: last pair is run %0d key %h, expected run %0d key %h",
              where,
              last_run,
              last_key[131:0],
              order_run[out_count-1],
              order_key[out_count-1]
              ));
    end else if (last_run !== 0 || last_key !== 0) begin
      error($sformatf("%s: last pair set with nothing committed", where));
    end
    if (out_sum !== expect_out_sum)
      error($sformatf("%s: out_sum %h, expected %h", where, out_sum, expect_out_sum));

    for (int run = 0; run < int'(CKPT_RUNS); run++) begin
      logic [31:0] committed = 32'(mem_field(area + 48'h100 + 48'(4 * run), 4));
      logic [31:0] arrived = 32'(mem_field(area + 48'h100 + 48'(4 * (CKPT_RUNS + run)), 4));
      int unsigned length = (run < int'(num_runs)) ? run_length[run] : 0;
      int unsigned expect_committed = prefix.exists(run) ? prefix[run] : 0;
      committed_sum += 64'(committed);
      arrived_sum += 64'(arrived);
      if (committed != expect_committed) begin
        if (errors - problems < MAX_MISMATCH_PRINT)
          error($sformatf(
                "%s: committed[%0d] = %0d, the output prefix holds %0d",
                where,
                run,
                committed,
                expect_committed
                ));
        continue;
      end
      if (!(committed <= arrived && arrived <= length)) begin
        if (errors - problems < MAX_MISMATCH_PRINT)
          error($sformatf(
                "%s: run %0d has committed %0d, arrived %0d, length %0d",
                where,
                run,
                committed,
                arrived,
                length
                ));
        continue;
      end
      if (arrived % 4 != 0 && arrived != length)
        error(
            $sformatf(
            "%s: arrived[%0d] = %0d is neither a chunk boundary nor the length", where, run, arrived
            ));
      for (int index = 0; index < int'(arrived); index++) begin
        bit first_read = corrupt_given && attempt == 0 && run == int'(corrupt_run)
            && index == int'(corrupt_index);
        expect_in_sum += first_read ? corrupt_crc : run_crc[run][index];
      end
    end
    if (committed_sum !== out_count)
      error($sformatf(
            "%s: committed counts sum to %0d, out_count %0d", where, committed_sum, out_count));
    if (arrived_sum !== in_count)
      error($sformatf("%s: arrived counts sum to %0d, in_count %0d", where, arrived_sum, in_count));
    if (in_sum !== expect_in_sum)
      error($sformatf("%s: in_sum %h, the arrived entries give %h", where, in_sum, expect_in_sum));

    // The committed output must already be in memory
    for (
        longint unsigned byte_index = 0; byte_index < out_count * entry_bytes; byte_index += 64
    ) begin
      addr_t addr = addr_t'(original_desc[191:128]) + 48'(byte_index);
      if (!expect_data.exists(addr) || mem_read(addr) !== expect_data[addr]) begin
        error($sformatf("%s: committed output line %h differs from the model", where, addr));
        break;
      end
    end
    progress($sformatf(
             "%s: %0d committed, %0d counted on input, %0d errors",
             where,
             out_count,
             in_count,
             errors - problems
             ));
  endfunction

  // Build a resume descriptor in the next submission slot
  function automatic void put_resume(int attempt, int unsigned slot, addr_t load, addr_t store);
    line_t desc = '0;
    desc[7:0] = 8'd3;
    desc[31:16] = 16'h300 + 16'(attempt);
    desc[127:64] = 64'(load);
    desc[255:192] = 64'(store);
    mem_lines[sq_base+48'(64*slot)] = desc;
  endfunction

  function automatic bit stop_due(ckpt_stop_t stop, longint unsigned start);
    addr_t out_addr = addr_t'(original_desc[191:128]);
    longint unsigned final_offset = (total_out_count * entry_bytes_of_job() - 1) / 256 * 256;
    case (stop.trigger)
      "cycles": return cycle - start >= stop.value;
      "rd_beats": return attempt_rd_beats >= stop.value;
      "out_at": return out_aw_seen && out_aw_top >= out_addr + 48'(stop.value);
      "final_burst": return out_aw_seen && out_aw_top >= out_addr + 48'(final_offset);
      "out_pending": return out_pending >= stop.value;
      "ckpt_load": return load_ars >= stop.value;
      "ckpt_write": return ckpt_aws >= stop.value;
      "ids_full": return fcst_ids_full(stop.value);
      default: begin
        bit due;
        if (!rules_trigger(stop, due)) fail_now($sformatf("job.txt: unknown trigger '%s'", stop.trigger));
        return due;
      end
    endcase
    return 1'b0;
  endfunction

  task automatic service_irq();
    logic [31:0] status;
    csr_read(REG_IRQ_STATUS, status);
    if (status[2:0] == 3'd0) error("irq high with IRQ_STATUS clear");
    irq_events++;
    csr_write(REG_IRQ_STATUS, status);
  endtask

  task automatic wait_cq_tail(int unsigned target);
    logic [31:0] tail;
    longint unsigned next_report = cycle + REPORT_EVERY;
    forever begin
      csr_read(REG_CQ_TAIL, tail);
      if (tail == target) break;
      for (int i = 0; i < POLL_GAP && !irq; i++) @(negedge clk);
      if (irq) service_irq();
      if (cycle >= next_report) begin
        progress($sformatf(
                 "waiting: CQ_TAIL %0d of %0d, %0d reads and %0d writes outstanding",
                 tail,
                 target,
                 rd_outstanding,
                 wr_outstanding
                 ));
        next_report = cycle + REPORT_EVERY;
      end
    end
  endtask

  task automatic arm_faults(ckpt_attempt_t plan, bit arm);
    foreach (plan.arms[i]) begin
      ckpt_arm_t fault = plan.arms[i];
      if (fault.in_load) fault.addr += load_lo;
      u_rd_mem.attempt_count.delete(fault.addr);
      case (fault.kind)
        "rd_slverr":
        if (arm) rd_slverr_attempts[fault.addr] = fault.value;
        else rd_slverr_attempts.delete(fault.addr);
        "rd_decerr":
        if (arm) rd_decerr_addr[fault.addr] = 1'b1;
        else rd_decerr_addr.delete(fault.addr);
        "rd_noresp":
        if (arm) rd_noresp_addr[fault.addr] = 1'b1;
        else rd_noresp_addr.delete(fault.addr);
        "wr_bresp":
        if (arm) wr_bresp_addr[fault.addr] = 2'(fault.value);
        else wr_bresp_addr.delete(fault.addr);
        "wr_nob":
        if (arm) wr_nob_addr[fault.addr] = 1'b1;
        else wr_nob_addr.delete(fault.addr);
        "rd_corrupt":
        if (arm) rd_corrupt_byte[fault.addr] = fault.value;
        else rd_corrupt_byte.delete(fault.addr);
        "wr_late":
        if (arm) begin
          if (fault.value > 1) fail_now("job.txt: 'wr_late' is released in the drain (0) or the next job (1)");
          u_wr_mem.b_late_addr[fault.addr] = 1'b1;
          u_wr_mem.b_late_aw_cycle.delete(fault.addr);
          u_wr_mem.b_late_sent_cycle.delete(fault.addr);
        end else begin
          u_wr_mem.b_late_addr.delete(fault.addr);
        end
        default: fail_now($sformatf("job.txt: unknown armed fault '%s'", fault.kind));
      endcase
    end
  endtask

  task automatic apply_flips(ckpt_attempt_t plan, addr_t area);
    foreach (plan.flips[i]) begin
      addr_t addr = area + 48'(plan.flips[i].offset);
      line_t data = mem_read(addr);
      data[8*addr[5:0]+:8] ^= plan.flips[i].mask;
      mem_lines[line_of(addr)] = data;
    end
  endtask

  task automatic apply_pokes(ckpt_attempt_t plan);
    foreach (plan.pokes[i]) begin
      line_t data = mem_read(plan.pokes[i].addr);
      data[8*plan.pokes[i].addr[5:0]+:8] ^= plan.pokes[i].mask;
      mem_lines[line_of(plan.pokes[i].addr)] = data;
    end
  endtask

  // Check a completion record against the plan
  function automatic void check_record(int attempt, bit fresh, record_t record,
                                       ckpt_expect_t outcome);
    logic [15:0] tag = fresh ? original_desc[31:16] : 16'h300 + 16'(attempt);
    logic [7:0] opcode = fresh ? original_desc[7:0] : 8'd3;
    string text = record_text(record);
    progress($sformatf("job %0d record: %s", attempt, text));
    if (record.tag !== tag || record.opcode !== opcode)
      error($sformatf(
            "job %0d: record tag 0x%04h opcode %0d, expected 0x%04h and %0d",
            attempt,
            record.tag,
            record.opcode,
            tag,
            opcode
            ));
    if (record.status !== 8'(outcome.status) || record.code !== 8'(outcome.code)) begin
      error($sformatf(
            "job %0d: status %0d code 0x%02h, expected status %0d code 0x%02h",
            attempt,
            record.status,
            record.code,
            outcome.status,
            outcome.code
            ));
    end
    if (record.unit !== 8'(outcome.unit) || record.run !== outcome.run
        || record.offset !== outcome.offset)
      error($sformatf(
            "job %0d: unit %0d run %0d offset %0d, expected %0d, %0d and %0d",
            attempt,
            record.unit,
            record.run,
            record.offset,
            outcome.unit,
            outcome.run,
            outcome.offset
            ));
    if (record.flags !== 8'(outcome.flags))
      error($sformatf(
            "job %0d: record flags %0d, expected %0d", attempt, record.flags, outcome.flags));
    if (outcome.status == 0 && (record.out_count !== total_out_count
        || record.out_sum !== total_out_sum || record.in_count !== total_in_count
        || record.in_sum !== total_in_sum))
      error($sformatf(
            "job %0d: totals differ from the uninterrupted job (out %0d/%h in %0d/%h)",
            attempt,
            total_out_count,
            total_out_sum,
            total_in_count,
            total_in_sum
            ));
    if ((outcome.code == 8'h03 || (!fresh && outcome.code == 8'h02)) && (record.out_count !== 0
        || record.out_sum !== 0 || record.in_count !== 0 || record.in_sum !== 0))
      error($sformatf(
            "job %0d: CKPT_BAD or RUN_BAD record of a resume has nonzero counts or sums", attempt));
  endfunction

  // Compare the record totals with the checkpoint that the job wrote
  function automatic void check_record_totals(int attempt, record_t record, addr_t area);
    if (record.out_count !== mem_field(
            area + 48'h48, 8
        ) || record.out_sum !== mem_field(
            area + 48'h50, 8
        ) || record.in_count !== mem_field(
            area + 48'h58, 8
        ) || record.in_sum !== mem_field(
            area + 48'h60, 8
        ))
      error($sformatf("job %0d: record totals differ from its checkpoint", attempt));
  endfunction

  // Measure the fatal-error budget at the ports and against CKPT_CYCLES
  task automatic report_budget(int attempt);
    logic [31:0] counted;
    longint measured;
    csr_read(REG_CKPT_CYCLES, counted);
    if (record_b_cycle < 0 || last_data_resp < 0) begin
      error($sformatf(
            "job %0d: budget not measured, record B %0d, last response %0d",
            attempt,
            record_b_cycle,
            last_data_resp
            ));
      return;
    end
    measured = record_b_cycle - last_data_resp;

    // A withheld B counts from its time-out, its AW plus TIMEOUT
    if (withheld_aw_cycle >= 0) begin
      longint deadline = withheld_aw_cycle
          + longint'(timeout_default ? TIMEOUT_RESET : timeout_value);
      if (deadline > last_data_resp) measured = record_b_cycle - deadline;
      progress($sformatf(
               "job %0d: withheld B due by cycle %0d, last response in cycle %0d",
               attempt,
               deadline,
               last_data_resp
               ));
    end
    $display("MEASURE %s_ckpt_budget %0d cycles at the ports, CKPT_CYCLES %0d (target <= %0d)",
             case_name, measured, counted, CKPT_BUDGET);
    report_phases(attempt, record_b_cycle - measured, write_lo);
    if (measured > longint'(CKPT_BUDGET))
      error($sformatf("checkpoint budget %0d cycles above %0d", measured, CKPT_BUDGET));
    if (counted > CKPT_BUDGET) error($sformatf("CKPT_CYCLES %0d above %0d", counted, CKPT_BUDGET));
    if (longint'(counted) > measured + CKPT_CYCLES_SLACK
        || longint'(counted) + CKPT_CYCLES_SLACK < measured)
      error($sformatf(
            "CKPT_CYCLES %0d and the port measurement %0d differ by more than %0d",
            counted,
            measured,
            CKPT_CYCLES_SLACK
            ));
  endtask

  // Wait for a job whose completion record is lost, then check that CQ_TAIL stayed
  localparam int unsigned LOST_RECORD_SETTLE = 128;

  task automatic wait_record_lost(int attempt, int unsigned tail);
    logic [31:0] status;
    logic [31:0] value;
    while (record_aw_cycle < 0) begin
      for (int i = 0; i < POLL_GAP && !irq; i++) @(negedge clk);
      if (irq) service_irq();
    end
    do begin
      csr_read(REG_STATUS, status);
      if (irq) service_irq();
    end while (status[0]);

    // Give the write ID follower its detection margin when the record B timed out, because
    // no later AW moves the follower to the next ID
    if (record_b_cycle < 0) repeat (LOST_RECORD_SETTLE) @(negedge clk);
    csr_read(REG_CQ_TAIL, value);
    if (value != tail)
      error($sformatf("job %0d: CQ_TAIL %0d after a lost completion record, expected %0d", attempt,
                      value, tail));
    if (record_b_cycle < 0)
      progress($sformatf("job %0d: idle with the completion record lost, CQ_TAIL %0d, no record B",
                         attempt, value));
    else
      progress($sformatf("job %0d: idle with the completion record lost, CQ_TAIL %0d, B in cycle %0d",
                         attempt, value, record_b_cycle));
  endtask

  // Sum the checksums of the first entries of the model's order
  function automatic logic [63:0] prefix_sum(longint unsigned count);
    logic [63:0] sum = '0;
    for (longint unsigned n = 0; n < count; n++) sum += order_crc[n];
    return sum;
  endfunction

  // Check the output totals of a record that no checkpoint backs
  function automatic void check_prefix_totals(int attempt, record_t record);
    if (record.out_count > total_out_count || record.in_count > total_in_count) begin
      error($sformatf("job %0d: out_count %0d or in_count %0d above the job's %0d entries",
                      attempt, record.out_count, record.in_count, total_out_count));
      return;
    end
    if (record.out_sum !== prefix_sum(record.out_count))
      error($sformatf("job %0d: out_sum %h is not the checksum of the first %0d entries",
                      attempt, record.out_sum, record.out_count));
  endfunction

  // Check the record totals that the plan gives exactly
  function automatic void check_counts(int attempt, record_t record, ckpt_attempt_t plan);
    logic [63:0] sum;
    if (plan.counts_out > total_out_count) fail_now("job.txt: 'ckpt_counts' past the output");
    sum = prefix_sum(plan.counts_out);
    if (record.out_count !== plan.counts_out || record.out_sum !== sum)
      error($sformatf("job %0d: out %0d/%h, expected %0d/%h", attempt, record.out_count,
                      record.out_sum, plan.counts_out, sum));
    if (plan.counts_in_all && (record.in_count !== total_in_count
        || record.in_sum !== total_in_sum))
      error($sformatf("job %0d: in %0d/%h, expected every entry, %0d/%h", attempt,
                      record.in_count, record.in_sum, total_in_count, total_in_sum));
    if (!plan.counts_in_all && record.in_count > total_in_count)
      error($sformatf("job %0d: in_count %0d above the job's %0d entries", attempt,
                      record.in_count, total_in_count));
  endfunction

  // Run every job of the plan, one after another
  task automatic run_ckpt_plan();
    addr_t area_a = addr_t'(original_desc[255:192]);
    addr_t area_b = area_a + CKPT_AREA_B_OFFSET;
    addr_t current = start_area;
    bit have_ckpt = start_given;
    bit current_invalid = 1'b0;
    bit table_flipped = 1'b0;
    bit fresh = !start_given;
    int unsigned sq_index = 0;
    int unsigned cq_index = 0;
    int unsigned eq_index = 0;
    int unsigned written = 0;
    int unsigned ring = 1 << sq_size;
    logic [7:0] last_flags = '0;

    // Hold the checker to a checkpoint that the model wrote
    if (start_given) check_checkpoint(start_area, -1, 1'b0);

    start_jobs_program();
    for (int attempt = 0; attempt < int'(ckpt_attempt_count); attempt++) begin
      ckpt_attempt_t plan;
      bit flip_done = 1'b0;
      addr_t store;
      record_t record;
      bit was_reset = 1'b0;
      logic [31:0] info;
      logic [31:0] status;

      if (ckpt_plan.exists(attempt)) plan = ckpt_plan[attempt];
      if (!plan.outcome.given && plan.stops.size() == 0)
        fail_now($sformatf("job.txt: job %0d has no ckpt_expect", attempt));

      // Submit the original job or a resume of the last good checkpoint
      if (plan.fresh && !fresh) begin
        mem_lines[sq_base+48'(64*(sq_index%ring))] = original_desc;
        fresh = 1'b1;
      end
      if (fresh) begin
        store   = area_a;
        load_lo = '0;
        load_hi = '0;
      end else begin
        if (!have_ckpt) fail_now($sformatf("job %0d: no checkpoint to resume from", attempt));
        store = (current == area_a) ? area_b : area_a;
        put_resume(attempt, sq_index % ring, current, store);
        load_lo = current;
        load_hi = current + 48'(CKPT_BYTES);
        apply_flips(plan, current);
      end
      write_lo = store;
      write_hi = store + 48'(CKPT_BYTES);
      record_addr = cq_base + 48'(64 * (cq_index % (1 << cq_size)));
      arm_faults(plan, 1'b1);
      apply_pokes(plan);
      ckpt_clear_monitor();
      pay_flip = plan.pay_flip;
      pay_flip_due = -1;
      tree_flip_run = -1;

      // Check that CKPT_INFO keeps the last job's flags until the fetch
      if (plan.info) begin
        csr_read(REG_CKPT_INFO, info);
        if (info !== {30'd0, last_flags[1:0]})
          error($sformatf(
                "job %0d: CKPT_INFO 0x%h before the doorbell, last record flags %0d",
                attempt,
                info,
                last_flags
                ));
      end
      if (plan.scrub) scrub_output(attempt);
      if (plan.queue_flip != 0) b_hold_output = 1'b1;
      csr_write(REG_CTRL, 32'h1);
      rules_open();
      u_axil.write(REG_SQ_TAIL, (sq_index + 1) % ring);
      doorbell_cycle = u_axil.write_accept_cycle;
      watch($sformatf("job %0d", attempt));
      progress($sformatf(
               "job %0d: %s, doorbell SQ_TAIL = %0d",
               attempt,
               fresh ? "original merge" : $sformatf(
                   "resume of %h into %h", current, store
               ),
               (sq_index + 1) % ring
               ));

      // Start the planned in-job faults and register checks
      if (plan.queue_flip != 0)
        fork
          queue_flip_when_held(plan.queue_flip);
        join_none
      if (plan.tree_flip_given)
        fork
          tree_flip_after(plan.tree_flip_at, plan.tree_flip_target);
        join_none
      parity_flip_run = -1;
      parity_armed = 1'b0;
      if (plan.parity_flip_given)
        fork
          parity_flip_after(plan.parity_flip_at, plan.parity_flip_target, plan.parity_flip_pos);
        join_none
      if (plan.tag_flip_given)
        fork
          parity_flip_after(plan.tag_flip_at, plan.tag_flip_target, plan.tag_flip_pos,
                            ENTRY_TAG_LINE_BIT);
        join_none
      if (plan.free_flip_bits != 0)
        fork
          free_flip_after(plan.free_flip_bits, plan.free_flip_after);
        join_none
      key_flip = plan.key_flip;
      key_flip_due = -1;
      if (plan.order_flip_given)
        fork
          order_flip_at_start(plan.order_flip_run);
        join_none
      if (plan.state_flip_given)
        fork
          state_flip_at_load(plan.state_flip_run);
        join_none
      if (plan.count_flip_given)
        fork
          count_flip_after(plan.count_flip_at);
        join_none
      out_flip_run = -1;
      if (plan.out_flip_given)
        fork
          out_flip_at_line(plan.out_flip_line, plan.out_flip_byte, plan.out_flip_count);
        join_none
      offset_flipped_run = -1;
      if (plan.offset_flip_bits != 0)
        fork
          offset_flip_after(plan.offset_flip_bits, plan.offset_flip_run, plan.offset_flip_at);
        join_none
      out_ecc_hit = -1;
      out_ecc_watch = plan.out_ecc_given && plan.out_ecc_bits == 2;
      out_ecc_addr = addr_t'(original_desc[191:128]) + 48'(64 * plan.out_ecc_line);
      out_ecc_beat_cycle = -1;
      out_ecc_strobed = 0;
      out_ecc_late_aws = 0;
      if (plan.out_ecc_given)
        fork
          out_ecc_at_line(plan.out_ecc_fifo, plan.out_ecc_line, plan.out_ecc_bits);
        join_none
      foreach (plan.arms[i]) begin
        if (plan.arms[i].kind == "wr_late" && plan.arms[i].value == 0)
          fork
            late_b_in_drain(plan.arms[i].addr);
          join_none
      end
      if (late_b_next_given)
        fork
          late_b_in_next(late_b_next_addr);
        join_none
      if (plan.info) check_info_during_job(attempt, !fresh);

      // Issue the planned commands as their triggers come
      foreach (plan.stops[i]) begin
        ckpt_stop_t stop = plan.stops[i];
        while (!stop_due(stop, doorbell_cycle) && record_b_cycle < 0) @(negedge clk);
        if (!stop_due(stop, doorbell_cycle)) begin
          error($sformatf(
                "job %0d completed before its %s at %s %0d",
                attempt,
                stop.kind,
                stop.trigger,
                stop.value
                ));
          break;
        end
        progress($sformatf(
                 "job %0d: %s at %s %0d, %0d reads and %0d output bursts outstanding",
                 attempt,
                 stop.kind,
                 stop.trigger,
                 stop.value,
                 rd_outstanding,
                 out_pending
                 ));
        if (rd_outstanding < plan.stop_reads)
          error($sformatf(
                "job %0d: %0d read bursts in flight at the %s, the plan needs %0d",
                attempt,
                rd_outstanding,
                stop.kind,
                plan.stop_reads
                ));

        // Check the loading and writing bits while they must be set
        if (stop.trigger == "ckpt_load" || stop.trigger == "ckpt_write") begin
          int unsigned bit_index = (stop.trigger == "ckpt_load") ? 2 : 3;
          csr_read(REG_CKPT_INFO, info);
          if (!info[bit_index])
            error($sformatf(
                  "job %0d: CKPT_INFO 0x%h without bit %0d at %s %0d",
                  attempt,
                  info,
                  bit_index,
                  stop.trigger,
                  stop.value
                  ));
        end

        // Release held output B responses together once the command is in
        if (stop.kind != "reset" && rules_exact(stop)) begin
          rules_stop_write(attempt, stop, (stop.kind == "abort") ? 32'h2 :
                           (stop.kind == "both") ? 32'h6 : 32'h5);
          b_hold_output = 1'b0;
        end else if (stop.kind == "abort") begin
          csr_write(REG_CTRL, 32'h2);
          b_hold_output = 1'b0;
        end else if (stop.kind == "preempt") begin
          csr_write(REG_CTRL, 32'h5);
          b_hold_output = 1'b0;
        end else if (stop.kind == "both") begin
          csr_write(REG_CTRL, 32'h6);
          b_hold_output = 1'b0;
        end else begin
          apply_reset(1'b1);
          clear_run_state();
          load_mem();
          start_jobs_program();
          was_reset = 1'b1;
          break;
        end

        rules_command(u_axil.write_accept_cycle);

        // Plant the count-table error once the job has stopped
        if (plan.table_flip.given && !flip_done) begin
          flip_count_table(plan.table_flip);
          flip_done = 1'b1;
          table_flipped = 1'b1;
        end
      end
      if (was_reset) begin
        arm_faults(plan, 1'b0);
        fresh = 1'b1;
        have_ckpt = 1'b0;
        sq_index = 0;
        cq_index = 0;
        eq_index = 0;
        written = 0;
        continue;
      end

      // Wait for the record and check it
      if (plan.lost_done) begin
        wait_record_lost(attempt, cq_index % (1 << cq_size));
      end else begin
        wait_cq_tail((cq_index + 1) % (1 << cq_size));
        do csr_read(REG_STATUS, status); while (status[0]);
        while (record_b_cycle < 0) @(negedge clk);
      end
      record = read_record(record_addr);
      if (!plan.outcome.given)
        fail_now($sformatf("job %0d completed without its planned reset", attempt));
      plan.outcome = rules_outcome(attempt, record, plan.outcome);
      rules_check(attempt, record, plan.outcome);
      if (plan.tree_flip_given && tree_flip_run < 0)
        error($sformatf("job %0d: no leaf table read of run %0d to flip", attempt, plan.tree_flip_target));
      if (plan.parity_flip_given && parity_flip_run < 0)
        error($sformatf(
              "job %0d: entry of run %0d at key slot position %0d never stored in cell 2",
              attempt,
              plan.parity_flip_target,
              plan.parity_flip_pos
              ));
      if (plan.tag_flip_given && parity_flip_run < 0)
        error($sformatf(
              "job %0d: entry of run %0d at key slot position %0d never stored in cell 2",
              attempt,
              plan.tag_flip_target,
              plan.tag_flip_pos
              ));
      parity_armed = 1'b0;
      if (plan.out_flip_given && out_flip_run < 0)
        error($sformatf(
              "job %0d: output line %0d never passed through the assembler FIFO RAM",
              attempt,
              plan.out_flip_line
              ));
      if (plan.out_ecc_given && out_ecc_hit < 0)
        error($sformatf(
              "job %0d: output line %0d never passed through the %s FIFO RAM",
              attempt,
              plan.out_ecc_line,
              plan.out_ecc_fifo
              ));
      if (out_ecc_watch) check_out_ecc(attempt, plan.out_ecc_fifo, plan.out_ecc_line, record);
      if (plan.offset_flip_bits != 0 && offset_flipped_run < 0)
        error($sformatf("job %0d: the count word of run %0d was never flipped", attempt,
                        plan.offset_flip_run));
      else if (plan.offset_flip_bits > 1) check_offset_ecc(attempt, plan.offset_flip_run, record);
      if (plan.write_stop_given) check_write_stop(attempt, plan.write_stop_at, record);
      out_ecc_watch = 1'b0;
      check_late_b(attempt, plan);
      check_late_b_commit(attempt, plan, record);
      write_ids_counters($sformatf("after job %0d", attempt));
      if (plan.key_flip.given && key_flip.given)
        error($sformatf("job %0d: the chunk for the key slot flip never landed", attempt));
      key_flip.given = 1'b0;
      check_record(attempt, fresh, record, plan.outcome);
      if (plan.counts_given) check_counts(attempt, record, plan);
      last_flags = record.flags;
      if (plan.outcome.status == 1 && plan.lost_error) begin
        progress($sformatf("job %0d: error record lost, EQ_TAIL stays at %0d", attempt,
                           eq_index % (1 << eq_size)));
      end else if (plan.outcome.status == 1) begin
        addr_t error_addr = eq_base + 48'(64 * (eq_index % (1 << eq_size)));
        line_t error_line = mem_read(error_addr);
        line_t done_line = mem_read(record_addr);
        if (error_line[383:0] !== done_line[383:0] || error_line[511:448] !== done_line[511:448])
          error($sformatf("job %0d: error record differs from the completion record", attempt));
        eq_index++;
      end
      csr_expect(REG_EQ_TAIL, eq_index % (1 << eq_size), "EQ_TAIL");
      csr_read(REG_CKPT_INFO, info);
      rules_resume_flags(attempt, fresh, record, info);
      if (info[1:0] !== record.flags[1:0])
        error($sformatf("job %0d: CKPT_INFO 0x%h with record flags %0d", attempt, info, record.flags
              ));
      if (plan.lost_ckpt && (info[0] !== 1'b0 || info[3:2] !== 2'd0))
        error($sformatf("job %0d: CKPT_INFO 0x%h after a failed checkpoint write", attempt, info));
      if (plan.budget) report_budget(attempt);

      // A count-table error leaves a checkpoint that a resume must reject
      if (plan.table_flip.given) begin
        logic [31:0] uncorr;
        csr_read(REG_CKPT_UNCORR, uncorr);
        if (uncorr == 0)
          error($sformatf("job %0d: CKPT_UNCORR 0 after a count-table flip", attempt));
        if (ckpt_aws == 0) error($sformatf("job %0d: no checkpoint written", attempt));
        if (mem_field(store + 48'h44, 4) & 64'h1)
          error($sformatf("job %0d: checkpoint flag [0] set after a count-table error", attempt));
        if (record.flags[0]) error($sformatf("job %0d: record flag [0] set", attempt));
        current = store;
        have_ckpt = 1'b1;
        current_invalid = 1'b1;
        progress($sformatf(
                 "job %0d: checkpoint at %h marked invalid, CKPT_UNCORR %0d", attempt, store, uncorr
                 ));
      end else if (record.flags[0]) begin
        bit cleared = record.status == 8'd1 && ((record.unit == 8'd7
            && (record.code == 8'h52 || record.code == 8'h53))
            || (record.unit == 8'd8 && record.code == 8'h60 && plan.queue_flip != 0));
        if (ckpt_aws == 0)
          error($sformatf("job %0d: flags say written, no checkpoint AW", attempt));
        check_checkpoint(store, attempt, cleared);
        if (!cleared) check_record_totals(attempt, record, store);
        current   = store;
        have_ckpt = 1'b1;
        written++;
        current_invalid = 1'b0;
      end else if (plan.lost_ckpt) begin
        // The previous checkpoint stays the one to resume from
        if (ckpt_aws == 0) error($sformatf("job %0d: no checkpoint burst issued", attempt));
        check_prefix_totals(attempt, record);
        progress($sformatf(
                 "job %0d: %0d checkpoint bursts issued, checkpoint not written, %s",
                 attempt,
                 ckpt_aws,
                 have_ckpt ? $sformatf("next resume loads %h", current) : "none to resume from"
                 ));
      end else if (ckpt_aws != 0) begin
        error($sformatf("job %0d: %0d checkpoint writes without record flag [0]", attempt, ckpt_aws
              ));
      end
      if ((plan.outcome.code == 8'h03 || (!fresh && plan.outcome.code == 8'h02)) && out_aws != 0)
        error($sformatf(
              "job %0d: job that failed its load check wrote %0d output bursts", attempt, out_aws));

      if (plan.pay_flip.given && pay_flip.given)
        error($sformatf("job %0d: the chunk for the payload flip never landed", attempt));
      pay_flip.given = 1'b0;
      if (!fresh && current_invalid && plan.outcome.code == 8'h03) have_ckpt = 1'b0;
      if (!fresh) apply_flips(plan, load_lo);
      apply_pokes(plan);
      arm_faults(plan, 1'b0);
      fresh = 1'b0;
      sq_index++;
      if (!plan.lost_done) cq_index++;

      // Reset between jobs with memory kept, which clears a withheld B
      if (plan.reset_after) begin
        while (wr_outstanding != 0) @(negedge clk);
        progress($sformatf("job %0d: reset with memory kept", attempt));
        apply_reset(1'b0);
        start_jobs_program();
        sq_index = 0;
        cq_index = 0;
        eq_index = 0;
        written = 0;
        last_flags = '0;
      end
    end

    // Let the write model drain, then check rings, counters and memory
    while (wr_outstanding != 0) @(negedge clk);
    repeat (SETTLE_CYCLES) @(negedge clk);
    watch("the final checks");
    if (!table_flipped) csr_expect(REG_CKPT_WRITTEN, written, "CKPT_WRITTEN");
    check_registers();
    check_memory();
  endtask
