-f rtl/common.f
-f rtl/keynorm.f
-f rtl/read.f
-f rtl/staging.f
-f rtl/tree.f
-f rtl/out.f
-f rtl/runform.f
-f rtl/ckpt.f
-f rtl/job.f
-f rtl/csr.f
rtl/top/ibs_reset_fanout.sv
rtl/top/ibs_top.sv
