rtl/job/ibs_job_engine.sv
