rtl/csr/ibs_csr.sv
