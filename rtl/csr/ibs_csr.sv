// Control and status registers

module ibs_csr #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned DEEP_LEVELS = 7,
    parameter int unsigned KEY_W = 132
) (
    input logic clk,
    input logic rst_n,
    ibs_csr_if.csr csr,
    input ibs_pkg::evt_t evt,
    output logic irq,
    input logic [11:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready
);
  import ibs_pkg::*;

  localparam int unsigned ERR_COUNTERS = 25;
  localparam int unsigned ERR_INDEX_W = 5;
  localparam int unsigned BASE_LO_W = 26;
  localparam int unsigned BASE_HI_W = AXI_ADDR_W - 32;
  localparam int unsigned IRQ_W = 3;

  // Performance counter addresses
  localparam logic [11:0] REG_JOBS_DONE = 12'h180;
  localparam logic [11:0] REG_JOBS_FAILED = 12'h184;
  localparam logic [11:0] REG_BUSY_CYCLES_LO = 12'h188;
  localparam logic [11:0] REG_BUSY_CYCLES_HI = 12'h18C;
  localparam logic [11:0] REG_OUT_ENTRIES_LO = 12'h190;
  localparam logic [11:0] REG_OUT_ENTRIES_HI = 12'h194;
  localparam logic [11:0] REG_PRED_HOLD = 12'h198;
  localparam logic [11:0] REG_RD_BEATS = 12'h19C;
  localparam logic [11:0] REG_FIRST_WRITE = 12'h1A0;
  localparam logic [11:0] REG_TREE_DEFER = 12'h1A4;
  localparam logic [11:0] REG_CKPT_WRITTEN = 12'h1A8;
  localparam logic [11:0] REG_CKPT_CYCLES = 12'h1AC;
  localparam logic [11:0] REG_RF_TILES = 12'h1B0;
  localparam logic [11:0] REG_CNT_LAST = REG_CNT_BASE + 12'(4 * (ERR_COUNTERS - 1));

  localparam logic [31:0] CONFIG_VALUE = {
    8'd0, 8'(AXI_ID_W), 8'(KEY_W), 4'(DEEP_LEVELS), 4'(LEVELS)
  };

  typedef struct packed {
    logic eq_drop;
    logic eq;
    logic cq;
  } irq_bits_t;

  // Control registers
  logic ctrl_enable;
  logic [31:0] timeout;
  irq_bits_t irq_status;
  irq_bits_t irq_enable;
  logic [BASE_LO_W-1:0] sq_base_lo;
  logic [BASE_HI_W-1:0] sq_base_hi;
  logic [3:0] sq_size;
  logic [15:0] sq_tail;
  logic [BASE_LO_W-1:0] cq_base_lo;
  logic [BASE_HI_W-1:0] cq_base_hi;
  logic [3:0] cq_size;
  logic [15:0] cq_head;
  logic [BASE_LO_W-1:0] eq_base_lo;
  logic [BASE_HI_W-1:0] eq_base_hi;
  logic [3:0] eq_size;
  logic [15:0] eq_head;

  // Counters
  logic [31:0] err_count[ERR_COUNTERS];
  logic [ERR_COUNTERS-1:0] err_event;
  logic [ERR_COUNTERS-1:0] err_clear;
  logic [31:0] jobs_done;
  logic [31:0] jobs_failed;
  logic [63:0] busy_cycles;
  logic [31:0] busy_cycles_hold;
  logic [63:0] out_entries;
  logic [31:0] out_entries_hold;
  logic [31:0] pred_hold;
  logic [31:0] rd_beats;
  logic [31:0] first_write;
  logic [31:0] first_write_run;
  logic first_write_timing;
  logic [31:0] tree_defer;
  logic [31:0] ckpt_written;
  logic [31:0] ckpt_cycles;
  logic [31:0] rf_tiles;

  // Write channel
  logic aw_held;
  logic [11:0] aw_addr;
  logic w_held;
  logic [31:0] w_data;
  logic [3:0] w_strb;
  logic write_fire;
  logic [11:0] write_addr;
  logic write_any;
  logic config_locked;

  // Read channel
  logic ar_held;
  logic [11:0] ar_addr;
  logic read_fire;
  logic [11:0] read_addr;
  logic [31:0] read_value;

  // Merge enabled write bytes into an old value
  function automatic logic [31:0] apply_bytes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // Write a ring base low register, bits [5:0] read 0
  function automatic logic [BASE_LO_W-1:0] apply_base_lo(logic [BASE_LO_W-1:0] old,
                                                         logic [31:0] data, logic [3:0] strb);
    return BASE_LO_W'(apply_bytes({old, 6'd0}, data, strb) >> 6);
  endfunction

  // Ignore prot and the byte offset of the address
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  assign s_axil_bresp  = RESP_OKAY;
  assign s_axil_rresp  = RESP_OKAY;

  // Hold AW and W until both are present
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready <= 1'b0;
      s_axil_bvalid <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
        s_axil_awready <= 1'b0;
      end else if (write_fire) begin
        aw_held <= 1'b0;
        s_axil_awready <= 1'b1;
      end else begin
        s_axil_awready <= !aw_held;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
        s_axil_wready <= 1'b0;
      end else if (write_fire) begin
        w_held <= 1'b0;
        s_axil_wready <= 1'b1;
      end else begin
        s_axil_wready <= !w_held;
      end

      if (write_fire) begin
        s_axil_bvalid <= 1'b1;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= {s_axil_awaddr[11:2], 2'b00};
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  assign write_fire = aw_held && w_held && (!s_axil_bvalid || s_axil_bready);
  assign write_addr = aw_addr;
  assign write_any = write_fire && (w_strb != 4'd0);
  assign config_locked = ctrl_enable || csr.busy;

  // Hold AR until R is free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      s_axil_arready <= 1'b0;
      s_axil_rvalid <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
        s_axil_arready <= 1'b0;
      end else if (read_fire) begin
        ar_held <= 1'b0;
        s_axil_arready <= 1'b1;
      end else begin
        s_axil_arready <= !ar_held;
      end

      if (read_fire) begin
        s_axil_rvalid <= 1'b1;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= {s_axil_araddr[11:2], 2'b00};
    end
    if (read_fire) begin
      s_axil_rdata <= read_value;
    end
  end

  assign read_fire = ar_held && (!s_axil_rvalid || s_axil_rready);
  assign read_addr = ar_addr;

  // Control, interrupt and ring registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      csr.abort <= 1'b0;
      csr.preempt <= 1'b0;
      timeout <= TIMEOUT_RESET;
      irq_status <= '0;
      irq_enable <= '0;
      sq_base_lo <= '0;
      sq_base_hi <= '0;
      sq_size <= '0;
      sq_tail <= '0;
      cq_base_lo <= '0;
      cq_base_hi <= '0;
      cq_size <= '0;
      cq_head <= '0;
      eq_base_lo <= '0;
      eq_base_hi <= '0;
      eq_size <= '0;
      eq_head <= '0;
    end else begin
      csr.abort   <= 1'b0;
      csr.preempt <= 1'b0;

      // A software write to CTRL wins over the engine clearing ENABLE in the same cycle.
      if (write_fire && write_addr == REG_CTRL && w_strb[0]) begin
        ctrl_enable <= w_data[0];
        csr.abort   <= w_data[1];
        csr.preempt <= w_data[2] && !w_data[1];
      end else if (csr.enable_clr) begin
        ctrl_enable <= 1'b0;
      end

      // Set wins over a W1C in the same cycle
      irq_status <= irq_status & ~((write_fire && write_addr == REG_IRQ_STATUS && w_strb[0]) ?
          w_data[IRQ_W-1:0] : '0);
      if (csr.cq_written) begin
        irq_status.cq <= 1'b1;
      end
      if (csr.eq_written) begin
        irq_status.eq <= 1'b1;
      end
      if (csr.eq_dropped || evt.err_dropped) begin
        irq_status.eq_drop <= 1'b1;
      end

      if (write_fire) begin
        unique case (write_addr)
          REG_IRQ_ENABLE: begin
            if (w_strb[0]) begin
              irq_enable <= w_data[IRQ_W-1:0];
            end
          end
          REG_TIMEOUT: timeout <= apply_bytes(timeout, w_data, w_strb);
          REG_SQ_TAIL: sq_tail <= 16'(apply_bytes({16'd0, sq_tail}, w_data, w_strb));
          REG_CQ_HEAD: cq_head <= 16'(apply_bytes({16'd0, cq_head}, w_data, w_strb));
          REG_EQ_HEAD: eq_head <= 16'(apply_bytes({16'd0, eq_head}, w_data, w_strb));
          default: ;
        endcase

        if (!config_locked) begin
          unique case (write_addr)
            REG_SQ_BASE_LO: sq_base_lo <= apply_base_lo(sq_base_lo, w_data, w_strb);
            REG_SQ_BASE_HI: sq_base_hi <= 16'(apply_bytes({16'd0, sq_base_hi}, w_data, w_strb));
            REG_SQ_SIZE: sq_size <= 4'(apply_bytes({28'd0, sq_size}, w_data, w_strb));
            REG_CQ_BASE_LO: cq_base_lo <= apply_base_lo(cq_base_lo, w_data, w_strb);
            REG_CQ_BASE_HI: cq_base_hi <= 16'(apply_bytes({16'd0, cq_base_hi}, w_data, w_strb));
            REG_CQ_SIZE: cq_size <= 4'(apply_bytes({28'd0, cq_size}, w_data, w_strb));
            REG_EQ_BASE_LO: eq_base_lo <= apply_base_lo(eq_base_lo, w_data, w_strb);
            REG_EQ_BASE_HI: eq_base_hi <= 16'(apply_bytes({16'd0, eq_base_hi}, w_data, w_strb));
            REG_EQ_SIZE: eq_size <= 4'(apply_bytes({28'd0, eq_size}, w_data, w_strb));
            default: ;
          endcase
        end
      end
    end
  end

  // Outputs to the engine
  assign csr.enable  = ctrl_enable;
  assign csr.timeout = timeout;
  assign csr.sq_base = {sq_base_hi, sq_base_lo, 6'd0};
  assign csr.sq_size = sq_size;
  assign csr.sq_tail = sq_tail;
  assign csr.cq_base = {cq_base_hi, cq_base_lo, 6'd0};
  assign csr.cq_size = cq_size;
  assign csr.cq_head = cq_head;
  assign csr.eq_base = {eq_base_hi, eq_base_lo, 6'd0};
  assign csr.eq_size = eq_size;
  assign csr.eq_head = eq_head;

  // Interrupt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & irq_enable);
    end
  end

  // Error counter events, in address order
  assign err_event = {
    evt.offset_corr,
    evt.out_corr,
    evt.order_corr,
    evt.free_corr,
    evt.tree_table,
    evt.ckpt_uncorr,
    evt.ckpt_corr,
    evt.tree_parity,
    evt.state_uncorr,
    evt.state_corr,
    evt.err_dropped || csr.eq_dropped,
    evt.out_order,
    evt.in_order,
    evt.wr_stray,
    evt.wr_timeout,
    evt.wr_err,
    evt.rd_stray,
    evt.rd_timeout,
    evt.rd_decerr,
    evt.rd_slverr,
    evt.rd_retry,
    evt.ecc_key_uncorr,
    evt.ecc_key_corr,
    evt.ecc_pay_uncorr,
    evt.ecc_pay_corr
  };

  // Decode counter clears
  always_comb begin
    err_clear = '0;
    if (write_any && write_addr >= REG_CNT_BASE && write_addr <= REG_CNT_LAST) begin
      err_clear[ERR_INDEX_W'((write_addr-REG_CNT_BASE)>>2)] = 1'b1;
    end
  end

  // Error counters, a clear wins over an event
  always_ff @(posedge clk) begin
    for (int i = 0; i < ERR_COUNTERS; i++) begin
      if (!rst_n || err_clear[i]) begin
        err_count[i] <= '0;
      end else if (err_event[i]) begin
        err_count[i] <= err_count[i] + 32'd1;
      end
    end
  end

  // Performance counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_done <= '0;
      jobs_failed <= '0;
      busy_cycles <= '0;
      busy_cycles_hold <= '0;
      out_entries <= '0;
      out_entries_hold <= '0;
      pred_hold <= '0;
      rd_beats <= '0;
      first_write <= '0;
      first_write_run <= '0;
      first_write_timing <= 1'b0;
      tree_defer <= '0;
      ckpt_written <= '0;
      ckpt_cycles <= '0;
      rf_tiles <= '0;
    end else begin
      if (write_any && write_addr == REG_JOBS_DONE) begin
        jobs_done <= '0;
      end else if (csr.job_good) begin
        jobs_done <= jobs_done + 32'd1;
      end

      if (write_any && write_addr == REG_JOBS_FAILED) begin
        jobs_failed <= '0;
      end else if (csr.job_failed) begin
        jobs_failed <= jobs_failed + 32'd1;
      end

      if (write_any && (write_addr == REG_BUSY_CYCLES_LO || write_addr == REG_BUSY_CYCLES_HI)) begin
        busy_cycles <= '0;
        busy_cycles_hold <= '0;
      end else begin
        if (csr.busy) begin
          busy_cycles <= busy_cycles + 64'd1;
        end
        if (read_fire && read_addr == REG_BUSY_CYCLES_LO) begin
          busy_cycles_hold <= busy_cycles[63:32];
        end
      end

      if (write_any && (write_addr == REG_OUT_ENTRIES_LO || write_addr == REG_OUT_ENTRIES_HI)) begin
        out_entries <= '0;
        out_entries_hold <= '0;
      end else begin
        if (evt.out_entry) begin
          out_entries <= out_entries + 64'd1;
        end
        if (read_fire && read_addr == REG_OUT_ENTRIES_LO) begin
          out_entries_hold <= out_entries[63:32];
        end
      end

      if (write_any && write_addr == REG_PRED_HOLD) begin
        pred_hold <= '0;
      end else if (evt.pred_hold) begin
        pred_hold <= pred_hold + 32'd1;
      end

      if (write_any && write_addr == REG_RD_BEATS) begin
        rd_beats <= '0;
      end else if (evt.rd_beat) begin
        rd_beats <= rd_beats + 32'd1;
      end

      if (write_any && write_addr == REG_TREE_DEFER) begin
        tree_defer <= '0;
      end else if (evt.tree_defer) begin
        tree_defer <= tree_defer + 32'd1;
      end

      if (write_any && write_addr == REG_CKPT_WRITTEN) begin
        ckpt_written <= '0;
      end else if (evt.ckpt_written) begin
        ckpt_written <= ckpt_written + 32'd1;
      end

      if (write_any && write_addr == REG_CKPT_CYCLES) begin
        ckpt_cycles <= '0;
      end else if (csr.ckpt_cycles_valid) begin
        ckpt_cycles <= csr.ckpt_cycles;
      end

      if (write_any && write_addr == REG_RF_TILES) begin
        rf_tiles <= '0;
      end else if (evt.rf_tile) begin
        rf_tiles <= rf_tiles + 32'd1;
      end

      // Time the first output AW of each job
      if (csr.job_start) begin
        first_write_run <= '0;
        first_write_timing <= 1'b1;
      end else if (first_write_timing) begin
        first_write_run <= first_write_run + 32'd1;
        if (evt.first_aw) begin
          first_write_timing <= 1'b0;
        end
      end

      if (write_any && write_addr == REG_FIRST_WRITE) begin
        first_write <= '0;
      end else if (first_write_timing && evt.first_aw && !csr.job_start) begin
        first_write <= first_write_run + 32'd1;
      end
    end
  end

  // Read data
  always_comb begin
    read_value = '0;
    if (read_addr >= REG_CNT_BASE && read_addr <= REG_CNT_LAST) begin
      read_value = err_count[ERR_INDEX_W'((read_addr-REG_CNT_BASE)>>2)];
    end else begin
      unique case (read_addr)
        REG_ID: read_value = REG_ID_VALUE;
        REG_CONFIG: read_value = CONFIG_VALUE;
        REG_CTRL: read_value = {31'd0, ctrl_enable};
        REG_STATUS:
        read_value = {csr.cur_tag, csr.cur_opcode, 4'd0, csr.wr_ids_retired, csr.cq_full_wait,
            csr.draining, csr.busy};
        REG_IRQ_STATUS: read_value = {29'd0, irq_status};
        REG_IRQ_ENABLE: read_value = {29'd0, irq_enable};
        REG_TIMEOUT: read_value = timeout;
        REG_SQ_BASE_LO: read_value = {sq_base_lo, 6'd0};
        REG_SQ_BASE_HI: read_value = {16'd0, sq_base_hi};
        REG_SQ_SIZE: read_value = {28'd0, sq_size};
        REG_SQ_HEAD: read_value = {16'd0, csr.sq_head};
        REG_SQ_TAIL: read_value = {16'd0, sq_tail};
        REG_CQ_BASE_LO: read_value = {cq_base_lo, 6'd0};
        REG_CQ_BASE_HI: read_value = {16'd0, cq_base_hi};
        REG_CQ_SIZE: read_value = {28'd0, cq_size};
        REG_CQ_HEAD: read_value = {16'd0, cq_head};
        REG_CQ_TAIL: read_value = {16'd0, csr.cq_tail};
        REG_EQ_BASE_LO: read_value = {eq_base_lo, 6'd0};
        REG_EQ_BASE_HI: read_value = {16'd0, eq_base_hi};
        REG_EQ_SIZE: read_value = {28'd0, eq_size};
        REG_EQ_HEAD: read_value = {16'd0, eq_head};
        REG_EQ_TAIL: read_value = {16'd0, csr.eq_tail};
        REG_RF_STATUS: read_value = {csr.rf_tiles, 15'd0, csr.rf_active};
        REG_JOBS_DONE: read_value = jobs_done;
        REG_JOBS_FAILED: read_value = jobs_failed;
        REG_BUSY_CYCLES_LO: read_value = busy_cycles[31:0];
        REG_BUSY_CYCLES_HI: read_value = busy_cycles_hold;
        REG_OUT_ENTRIES_LO: read_value = out_entries[31:0];
        REG_OUT_ENTRIES_HI: read_value = out_entries_hold;
        REG_PRED_HOLD: read_value = pred_hold;
        REG_RD_BEATS: read_value = rd_beats;
        REG_FIRST_WRITE: read_value = first_write;
        REG_TREE_DEFER: read_value = tree_defer;
        REG_CKPT_WRITTEN: read_value = ckpt_written;
        REG_CKPT_CYCLES: read_value = ckpt_cycles;
        REG_CKPT_INFO: read_value = {28'd0, csr.ckpt_info};
        REG_RF_TILES: read_value = rf_tiles;
        default: read_value = '0;
      endcase
    end
  end

endmodule
