// Run former chunk loads with plain ports

module ibs_rf_fetch_wrap
  import ibs_pkg::*;
#(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned GROUPS = 64,
    parameter  int unsigned TILE_W = 28,
    localparam int unsigned SLOT_W = $clog2(GROUPS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              go,
    input  logic                              stop,
    input  logic [AXI_ADDR_W-1:0]             src_addr,
    input  logic [           1:0]             esz,
    input  logic [          39:0]             first_pos,
    input  logic [          39:0]             entries,
    input  logic [    TILE_W-1:0]             tiles_out,
    input  logic                              chunk_done,
    input  logic                              slot_free,
    output logic                              alloc_valid,
    output logic [    SLOT_W-1:0]             alloc_slot,
    output logic [           4:0]             alloc_count,
    output logic [           2:0]             alloc_chunks,
    output logic [           1:0][TILE_W-1:0] half_tile,
    output logic                              busy,
    output logic                              load_valid,
    input  logic                              load_ready,
    output logic [    LEVELS-1:0]             load_run,
    output logic [AXI_ADDR_W-1:0]             load_base,
    output logic [ RUN_LEN_W-1:0]             load_length,
    output logic [ RUN_LEN_W-1:0]             load_first,
    output logic [ RUN_LEN_W-1:0]             load_arrived
);

  ibs_run_load_if #(.RUN_W(LEVELS)) load ();

  // Run loads
  assign load_valid = load.valid;
  assign load.ready = load_ready;
  assign load_run = load.run;
  assign load_base = load.base;
  assign load_length = load.length;
  assign load_first = load.first;
  assign load_arrived = load.arrived;

  ibs_rf_fetch #(
      .LEVELS(LEVELS),
      .GROUPS(GROUPS),
      .TILE_W(TILE_W)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .go          (go),
      .stop        (stop),
      .src_addr    (src_addr),
      .esz         (esz),
      .first_pos   (first_pos),
      .entries     (entries),
      .tiles_out   (tiles_out),
      .chunk_done  (chunk_done),
      .slot_free   (slot_free),
      .alloc_valid (alloc_valid),
      .alloc_slot  (alloc_slot),
      .alloc_count (alloc_count),
      .alloc_chunks(alloc_chunks),
      .half_tile   (half_tile),
      .busy        (busy),
      .load        (load.engine)
  );

endmodule
