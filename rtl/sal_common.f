rtl/common/sal_fifo.sv
rtl/common/sal_skid_buffer.sv
rtl/common/sal_rr_arbiter.sv
rtl/common/sal_age_matrix.sv
rtl/common/sal_ram_sp.sv
rtl/common/sal_ram_1r1w.sv
