rtl/core/tri_core_rvc.v
rtl/core/tri_core_fetch.v
rtl/core/tri_core_decode.v
rtl/core/tri_core_regfile.v
rtl/core/tri_core_alu.v
rtl/core/tri_core_mul.v
rtl/core/tri_core_div.v
rtl/core/tri_core_lsu.v
rtl/core/tri_core_csr.v
rtl/core/tri_core_vcfg.v
rtl/core/tri_core_vdec.v
rtl/core/tri_core_vmem.v
rtl/core/tri_core_vcheck.v
rtl/core/tri_core_hazard.v
rtl/core/tri_core_vdisp.v
rtl/core/tri_core_trig.v
rtl/core/tri_core_debug.v
rtl/core/tri_pmp.v
rtl/core/tri_core.v
