// Fatal error report from one unit

interface ibs_err_if;
  import ibs_pkg::*;

  err_t err;

  modport src(output err);

  modport dst(input err);
endinterface
