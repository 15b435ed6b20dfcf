// Job control broadcast

interface ibs_job_if;
  import ibs_pkg::*;

  // Engine to units
  logic start;
  logic stop;
  logic flush;
  job_cfg_t cfg;

  // Units to engine
  logic rd_idle;
  logic stg_idle;
  logic tree_idle;
  logic out_idle;
  logic wr_idle;
  logic out_done;
  logic [CNT_W-1:0] in_count;
  logic [CRC_W-1:0] in_sum;
  logic [CNT_W-1:0] out_count;
  logic [CRC_W-1:0] out_sum;

  modport engine(
      output start,
      output stop,
      output flush,
      output cfg,
      input rd_idle,
      input stg_idle,
      input tree_idle,
      input out_idle,
      input wr_idle,
      input out_done,
      input in_count,
      input in_sum,
      input out_count,
      input out_sum
  );

  modport rd(
      input start,
      input stop,
      input flush,
      input cfg,
      output rd_idle,
      output in_count,
      output in_sum
  );

  modport stg(input start, input stop, input flush, input cfg, output stg_idle);

  modport tree(input start, input stop, input flush, input cfg, output tree_idle);

  modport out(input start, input stop, input flush, input cfg, output out_idle);

  modport wr(
      input start,
      input stop,
      input flush,
      input cfg,
      output wr_idle,
      output out_done,
      output out_count,
      output out_sum
  );

  modport monitor(
      input start,
      input stop,
      input flush,
      input cfg,
      input rd_idle,
      input stg_idle,
      input tree_idle,
      input out_idle,
      input wr_idle,
      input out_done
  );
endinterface
