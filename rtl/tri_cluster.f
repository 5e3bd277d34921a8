+incdir+rtl/include
rtl/lib/tri_rst_sync.v
rtl/lib/tri_sram_2048x39.v
rtl/lib/tri_sram_256x256.v
rtl/lib/tri_rf_64x64.v
rtl/mem/tri_amo_alu.v
rtl/mem/tri_bank.v
rtl/mem/tri_bank_resv.v
rtl/mem/tri_bank_wfifo.v
rtl/mem/tri_secded_dec.v
rtl/mem/tri_secded_enc.v
rtl/xbar/tri_addr_map.v
rtl/xbar/tri_multi_queue.v
rtl/xbar/tri_tilexbar.v
rtl/xbar/tri_xbar_bank_arb.v
rtl/xbar/tri_xbar_core_map.v
rtl/xbar/tri_xbar_rsp_steer.v
rtl/xbar/tri_xbar_srcq.v
rtl/net/tri_net.v
rtl/net/tri_net_reg_link.v
rtl/net/tri_net_req_link.v
rtl/net/tri_net_rsp_link.v
rtl/net/tri_net_sys_port.v
rtl/icache/tri_icache.v
rtl/icache/tri_icache_refill.v
rtl/icache/tri_icache_tags.v
rtl/vec/tri_vec.v
rtl/vec/tri_vec_issue.v
rtl/vec/tri_vec_trace.v
rtl/vec/tri_vec_alu_elem.v
rtl/vec/tri_vec_alu_seq.v
rtl/vec/tri_vec_alu_simd.v
rtl/vec/tri_vec_decode.v
rtl/vec/tri_vec_md_seq.v
rtl/vec/tri_vec_perm.v
rtl/vec/tri_vec_perm_gather.v
rtl/vec/tri_vec_perm_mask.v
rtl/vec/tri_vec_perm_red.v
rtl/vec/tri_vec_regfile.v
rtl/vec/tri_vlsu.v
rtl/vec/tri_vlsu_agen.v
rtl/vec/tri_vlsu_check.v
rtl/vec/tri_vlsu_decode.v
rtl/vec/tri_vlsu_operand.v
rtl/vec/tri_vlsu_precheck.v
rtl/vec/tri_vlsu_probe.v
rtl/vec/tri_vlsu_probe_slice.v
rtl/vec/tri_vlsu_walk.v
rtl/core/tri_core.v
rtl/core/tri_core_alu.v
rtl/core/tri_core_csr.v
rtl/core/tri_core_decode.v
rtl/core/tri_core_div.v
rtl/core/tri_core_fetch.v
rtl/core/tri_core_lsu.v
rtl/core/tri_core_mul.v
rtl/core/tri_core_regfile.v
rtl/core/tri_core_rvc.v
rtl/core/tri_core_vcfg.v
rtl/core/tri_core_vdec.v
rtl/core/tri_core_vmem.v
rtl/core/tri_core_vcheck.v
rtl/core/tri_core_hazard.v
rtl/core/tri_core_vdisp.v
rtl/core/tri_core_trig.v
rtl/core/tri_core_debug.v
rtl/core/tri_pmp.v
rtl/vec/tri_vec_mul.v
rtl/vec/tri_vec_div.v
rtl/vec/tri_vec_fxp_lane.v
rtl/vec/tri_vec_fxp.v
rtl/vec/tri_vlsu_rsp.v
rtl/sys/tri_axi.v
rtl/sys/tri_axi_beat.v
rtl/sys/tri_axi_fifo.v
rtl/sys/tri_axi_master.v
rtl/sys/tri_axi_rr_arbiter.v
rtl/sys/tri_axi_skid.v
rtl/sys/tri_axi_slave.v
rtl/sys/tri_axi_slave_read.v
rtl/sys/tri_axi_slave_write.v
rtl/sys/tri_ctrl.v
rtl/sys/tri_dma.v
rtl/sys/tri_dma_ctrl.v
rtl/sys/tri_dma_buffer.v
rtl/sys/tri_dma_chan.v
rtl/sys/tri_dma_desc.v
rtl/sys/tri_dma_rsp.v
rtl/sys/tri_dma_stage.v
rtl/sys/tri_dma_walk.v
rtl/sys/tri_sync.v
rtl/sys/tri_dbg.v
rtl/sys/tri_dbg_cmd.v
rtl/sys/tri_dbg_sba.v
rtl/sys/tri_sysnode.v
rtl/sys/tri_sysnode_host.v
rtl/sys/tri_sysnode_hostrsp.v
rtl/sys/tri_sysnode_regbus.v
rtl/top/tri_tile.v
rtl/top/tri_tile_dbg.v
rtl/top/tri_port_gate.v
rtl/top/tri_cluster.v
