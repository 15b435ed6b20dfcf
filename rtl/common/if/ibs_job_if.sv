// Job control broadcast

interface ibs_job_if;
  import ibs_pkg::*;

  // Engine to units
  logic start;
  logic stop;
  logic flush;
  job_cfg_t cfg;
  job_seed_t seed;

  // Units to engine
  logic rd_idle;
  logic stg_idle;
  logic tree_idle;
  logic out_idle;
  logic wr_idle;
  logic wr_ids_retired;
  logic ckpt_idle;
  logic rf_idle;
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
      output seed,
      input rd_idle,
      input stg_idle,
      input tree_idle,
      input out_idle,
      input wr_idle,
      input wr_ids_retired,
      input ckpt_idle,
      input rf_idle,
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
      input seed,
      output rd_idle,
      output in_count,
      output in_sum
  );

  modport stg(input start, input stop, input flush, input cfg, input seed, output stg_idle);

  modport tree(input start, input stop, input flush, input cfg, input seed, output tree_idle);

  modport out(input start, input stop, input flush, input cfg, input seed, output out_idle);

  modport wr(
      input start,
      input stop,
      input flush,
      input cfg,
      input seed,
      output wr_idle,
      output wr_ids_retired,
      output out_done,
      output out_count,
      output out_sum
  );

  modport ckpt(input start, input stop, input flush, input cfg, input seed, output ckpt_idle);

  modport rf(input start, input stop, input flush, input cfg, input seed, output rf_idle);

  modport monitor(
      input start,
      input stop,
      input flush,
      input cfg,
      input seed,
      input rd_idle,
      input stg_idle,
      input tree_idle,
      input out_idle,
      input wr_idle,
      input out_done
  );
endinterface
