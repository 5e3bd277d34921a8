rtl/lib/tri_rst_sync.v
dv/unit/rst_sync/tb_rst_sync.sv
