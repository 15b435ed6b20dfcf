rtl/out/ibs_out_ecc_fifo.sv
rtl/out/ibs_out_asm.sv
rtl/out/ibs_wr_track.sv
rtl/out/ibs_write_mgr.sv
rtl/out/ibs_integrity_in.sv
rtl/out/ibs_integrity.sv
