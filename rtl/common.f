rtl/common/ibs_pkg.sv
rtl/common/ibs_secded_pkg.sv
rtl/common/if/ibs_job_if.sv
rtl/common/if/ibs_ctrl_rd_if.sv
rtl/common/if/ibs_run_load_if.sv
rtl/common/if/ibs_beat_if.sv
rtl/common/if/ibs_chunk_if.sv
rtl/common/if/ibs_refill_if.sv
rtl/common/if/ibs_pick_if.sv
rtl/common/if/ibs_alloc_if.sv
rtl/common/if/ibs_keyslot_if.sv
rtl/common/if/ibs_payload_rd_if.sv
rtl/common/if/ibs_tree_out_if.sv
rtl/common/if/ibs_pop_if.sv
rtl/common/if/ibs_wr_stream_if.sv
rtl/common/if/ibs_rec_wr_if.sv
rtl/common/if/ibs_err_if.sv
rtl/common/if/ibs_csr_if.sv
rtl/common/if/ibs_seed_if.sv
rtl/common/if/ibs_arrive_if.sv
rtl/common/if/ibs_rf_if.sv
rtl/common/ibs_ram_1rw.sv
rtl/common/ibs_ram_1r1w.sv
rtl/common/ibs_secded_enc.sv
rtl/common/ibs_secded_dec.sv
rtl/common/ibs_fifo.sv
rtl/common/ibs_ram_fifo.sv
rtl/common/ibs_crc64.sv
