rtl/out/ibs_out_ecc_fifo.sv
rtl/out/ibs_out_asm.sv
rtl/out/ibs_wr_track.sv
rtl/out/ibs_wr_response.sv
rtl/out/ibs_wr_record.sv
rtl/out/ibs_wr_beats.sv
rtl/out/ibs_write_mgr.sv
rtl/out/ibs_integrity_in.sv
rtl/out/ibs_integrity_out.sv
rtl/out/ibs_integrity.sv
