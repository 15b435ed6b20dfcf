// Registers and status between the CSR block and the job engine

interface ibs_csr_if;
  import ibs_pkg::*;

  // Control
  logic enable;
  logic abort;
  logic preempt;
  logic [31:0] timeout;
  logic [AXI_ADDR_W-1:0] sq_base;
  logic [3:0] sq_size;
  logic [15:0] sq_tail;
  logic [AXI_ADDR_W-1:0] cq_base;
  logic [3:0] cq_size;
  logic [15:0] cq_head;
  logic [AXI_ADDR_W-1:0] eq_base;
  logic [3:0] eq_size;
  logic [15:0] eq_head;

  // Status
  logic busy;
  logic draining;
  logic cq_full_wait;
  logic wr_ids_retired;
  logic [7:0] cur_opcode;
  logic [15:0] cur_tag;
  logic [15:0] sq_head;
  logic [15:0] cq_tail;
  logic [15:0] eq_tail;
  logic rf_active;
  logic [15:0] rf_tiles;
  logic [3:0] ckpt_info;
  logic [31:0] ckpt_cycles;

  // Events
  logic job_start;
  logic enable_clr;
  logic cq_written;
  logic eq_written;
  logic eq_dropped;
  logic job_good;
  logic job_failed;
  logic ckpt_cycles_valid;

  modport csr(
      output enable,
      output abort,
      output preempt,
      output timeout,
      output sq_base,
      output sq_size,
      output sq_tail,
      output cq_base,
      output cq_size,
      output cq_head,
      output eq_base,
      output eq_size,
      output eq_head,
      input busy,
      input draining,
      input cq_full_wait,
      input wr_ids_retired,
      input cur_opcode,
      input cur_tag,
      input sq_head,
      input cq_tail,
      input eq_tail,
      input rf_active,
      input rf_tiles,
      input ckpt_info,
      input ckpt_cycles,
      input job_start,
      input enable_clr,
      input cq_written,
      input eq_written,
      input eq_dropped,
      input job_good,
      input job_failed,
      input ckpt_cycles_valid
  );

  modport engine(
      input enable,
      input abort,
      input preempt,
      input timeout,
      input sq_base,
      input sq_size,
      input sq_tail,
      input cq_base,
      input cq_size,
      input cq_head,
      input eq_base,
      input eq_size,
      input eq_head,
      output busy,
      output draining,
      output cq_full_wait,
      output wr_ids_retired,
      output cur_opcode,
      output cur_tag,
      output sq_head,
      output cq_tail,
      output eq_tail,
      output rf_active,
      output rf_tiles,
      output ckpt_info,
      output ckpt_cycles,
      output job_start,
      output enable_clr,
      output cq_written,
      output eq_written,
      output eq_dropped,
      output job_good,
      output job_failed,
      output ckpt_cycles_valid
  );
endinterface
