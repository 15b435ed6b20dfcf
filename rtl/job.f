rtl/job/ibs_job_pkg.sv
rtl/job/ibs_job_desc.sv
rtl/job/ibs_job_loader.sv
rtl/job/ibs_job_record.sv
rtl/job/ibs_job_rec_mux.sv
rtl/job/ibs_job_fault.sv
rtl/job/ibs_job_runform.sv
rtl/job/ibs_job_resume.sv
rtl/job/ibs_job_seq.sv
rtl/job/ibs_job_engine.sv
