+incdir+dv/tb
dv/tb/tb_cluster.vlt
dv/tb/tri_tb_pkg.sv
dv/tb/tri_axi_if.sv
dv/tb/tri_axi_mem.sv
dv/tb/tri_axi_host.sv
dv/tb/tri_core_mon.sv
dv/tb/tri_dma_abort_mon.sv
dv/tb/tri_wfifo_mon.sv
dv/tb/tri_dma_quad_mon.sv
dv/tb/tri_bulk_wait_mon.sv
dv/tb/tri_grant_mon.sv
dv/tb/tri_barrier_mon.sv
dv/tb/tri_kernel_trace.sv
dv/tb/tb_cluster.sv
