rtl/sys/tri_axi.v
rtl/sys/tri_axi_master.v
rtl/sys/tri_axi_slave.v
rtl/sys/tri_axi_slave_read.v
rtl/sys/tri_axi_slave_write.v
rtl/sys/tri_axi_beat.v
rtl/sys/tri_axi_fifo.v
rtl/sys/tri_axi_skid.v
rtl/sys/tri_axi_rr_arbiter.v
dv/checkers/tri_axi_checker.sv
dv/unit/axi/tb_axi.sv
