.section .text.init
.globl _start
_start:
  li t0, 0x600
  csrs mstatus, t0
  la a0, data
  li t0, 128
  vsetvli t0, t0, e32, m8, tu, mu
  vle32.v v0, (a0)
  addi a0, a0, 128
  vle32.v v8, (a0)
  addi a0, a0, 128
  vle32.v v16, (a0)
  addi a0, a0, 128
  vle32.v v24, (a0)
  addi a0, a0, 128
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vmulhu.vv v8, v24, v16, v0.t
  li a2, 4
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmsltu.vv v15, v10, v26
  li a2, 27
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x0
  csrwi vxrm, 3
  vasubu.vv v16, v24, v8
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xe
  csrwi vxrm, 0
  vmv8r.v v24, v16
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vor.vi v12, v10, -9, v0.t
  li a2, 35
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmsltu.vv v1, v16, v24
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xfffffffe
  csrwi vxrm, 0
  vmv4r.v v8, v4
  li a2, 115
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x1b
  csrwi vxrm, 1
  vnmsac.vv v24, v16, v8
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vssrl.vx v16, v8, a1, v0.t
  li a2, 1
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x24
  csrwi vxrm, 3
  vsmul.vx v7, v13, a1
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmsgt.vi v20, v30, -15
  li a2, 5
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x36891eeb
  csrwi vxrm, 3
  vnsra.wv v25, v18, v8, v0.t
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vsra.vi v11, v4, 23, v0.t
  li a2, 0
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vwsub.vx v4, v21, a1, v0.t
  li a2, 4
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vwadd.vv v4, v18, v8
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x2ad9a40a
  csrwi vxrm, 3
  vxor.vv v28, v20, v12, v0.t
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x51423286
  csrwi vxrm, 2
  vasubu.vx v16, v24, a1, v0.t
  li a2, 15
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmadd.vv v6, v8, v19, v0.t
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xfffffffc
  csrwi vxrm, 1
  vzext.vf4 v16, v10, v0.t
  li a2, 39
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xfffffffc
  csrwi vxrm, 1
  vmv1r.v v8, v1
  li a2, 1
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vwaddu.wx v17, v26, a1
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vmv1r.v v5, v30
  li a2, 2
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x6ec15d38
  csrwi vxrm, 2
  vmsgt.vx v25, v3, a1, v0.t
  li a2, 30
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vwmaccu.vx v24, a1, v16, v0.t
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x1
  csrwi vxrm, 0
  vsrl.vi v8, v24, 11, v0.t
  li a2, 15
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmslt.vx v21, v8, a1, v0.t
  li a2, 27
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vminu.vx v20, v4, a1, v0.t
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vsadd.vi v13, v18, 9
  li a2, 1
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 3
  vmsltu.vv v28, v31, v8, v0.t
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xe8acabff
  csrwi vxrm, 3
  vmulhsu.vx v30, v4, a1, v0.t
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x28
  csrwi vxrm, 1
  vzext.vf2 v6, v11
  li a2, 9
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vaadd.vv v28, v4, v30
  li a2, 1
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vmsgt.vi v17, v12, -8, v0.t
  li a2, 11
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vzext.vf4 v28, v24, v0.t
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x5
  csrwi vxrm, 3
  vremu.vv v24, v16, v8
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmsltu.vx v16, v26, a1, v0.t
  li a2, 23
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vzext.vf2 v24, v20
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xfffffffc
  csrwi vxrm, 0
  vmseq.vx v12, v4, a1
  li a2, 7
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x26
  csrwi vxrm, 1
  vrsub.vx v30, v12, a1
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vsra.vv v16, v24, v20
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xf6bad673
  csrwi vxrm, 2
  vmslt.vx v30, v16, a1, v0.t
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vwsub.wv v8, v16, v28
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xae7024ed
  csrwi vxrm, 3
  vwmacc.vx v12, a1, v18, v0.t
  li a2, 0
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x2
  csrwi vxrm, 2
  vmsleu.vv v22, v12, v4
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xa
  csrwi vxrm, 3
  vmslt.vv v18, v22, v14
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x36beb903
  csrwi vxrm, 3
  vwaddu.vx v12, v18, a1, v0.t
  li a2, 1
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0xfffffffb
  csrwi vxrm, 1
  vnsra.wv v3, v16, v23, v0.t
  li a2, 0
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x1b
  csrwi vxrm, 3
  vsext.vf2 v22, v5, v0.t
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x28
  csrwi vxrm, 2
  vnsrl.wi v16, v8, 11, v0.t
  li a2, 7
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x11f10c60
  csrwi vxrm, 1
  vasubu.vx v4, v8, a1
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x14
  csrwi vxrm, 3
  vmsgt.vi v22, v5, -14
  li a2, 24
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x534e570f
  csrwi vxrm, 0
  vnmsac.vx v24, a1, v16, v0.t
  li a2, 3
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xfffffffe
  csrwi vxrm, 2
  vsbc.vxm v30, v11, a1, v0
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x3
  csrwi vxrm, 2
  vnmsac.vx v24, a1, v6
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vmulhu.vx v12, v16, a1, v0.t
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x0
  csrwi vxrm, 3
  vwsub.wx v16, v24, a1, v0.t
  li a2, 18
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x24
  csrwi vxrm, 2
  vmulh.vx v28, v24, a1, v0.t
  li a2, 22
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xe
  csrwi vxrm, 1
  vmadd.vx v16, a1, v8, v0.t
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x923b3bea
  csrwi vxrm, 1
  vaadd.vx v21, v28, a1, v0.t
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x12
  csrwi vxrm, 1
  vsadd.vx v16, v20, a1
  li a2, 3
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x1
  csrwi vxrm, 0
  vaadd.vv v13, v21, v31
  li a2, 0
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vsadd.vi v16, v24, -16
  li a2, 20
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x2
  csrwi vxrm, 1
  vssub.vx v16, v8, a1
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xe5346059
  csrwi vxrm, 3
  vsmul.vv v12, v20, v16
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x9
  csrwi vxrm, 1
  vmulhu.vx v28, v12, a1, v0.t
  li a2, 10
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vsbc.vxm v8, v26, a1, v0
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vmadd.vx v25, a1, v4
  li a2, 4
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x88d4161a
  csrwi vxrm, 3
  vmsleu.vv v27, v22, v28
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xce1c6152
  csrwi vxrm, 0
  vadc.vxm v24, v16, a1, v0
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x27
  csrwi vxrm, 3
  vsadd.vx v24, v30, a1, v0.t
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x2311cea
  csrwi vxrm, 0
  vnsra.wx v8, v24, a1
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x3
  csrwi vxrm, 3
  vwaddu.wx v10, v12, a1
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 3
  vzext.vf4 v18, v5
  li a2, 4
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x7e652242
  csrwi vxrm, 1
  vsaddu.vx v24, v10, a1, v0.t
  li a2, 4
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vmaxu.vv v2, v28, v4
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vzext.vf4 v4, v13
  li a2, 1
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x58d51a05
  csrwi vxrm, 2
  vmadc.vvm v8, v10, v19, v0
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0xef0756b9
  csrwi vxrm, 0
  vsll.vx v17, v30, a1, v0.t
  li a2, 5
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x5
  csrwi vxrm, 3
  vmv.v.x v18, a1
  li a2, 1
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vwadd.vx v18, v9, a1, v0.t
  li a2, 1
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x3
  csrwi vxrm, 2
  vwsubu.wx v15, v23, a1
  li a2, 4
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vmseq.vv v28, v26, v14
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xfffffffb
  csrwi vxrm, 1
  vwmacc.vx v14, a1, v26
  li a2, 28
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x1
  csrwi vxrm, 0
  vmax.vx v4, v18, a1, v0.t
  li a2, 1
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x0
  csrwi vxrm, 2
  vor.vi v26, v16, 1
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vwaddu.wv v20, v14, v16, v0.t
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x27
  csrwi vxrm, 2
  vmulhsu.vx v22, v4, a1
  li a2, 1
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x18
  csrwi vxrm, 1
  vmslt.vx v4, v9, a1
  li a2, 24
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmv2r.v v20, v16
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vwsub.wv v8, v12, v26
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vmerge.vxm v14, v6, a1, v0
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vmslt.vx v14, v8, a1
  li a2, 2
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xfffffffc
  csrwi vxrm, 3
  vxor.vi v4, v20, -13, v0.t
  li a2, 1
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vdivu.vv v18, v26, v12
  li a2, 26
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vaaddu.vx v16, v24, a1
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vmin.vx v31, v5, a1, v0.t
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vwadd.vv v8, v4, v20
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 3
  vsrl.vv v8, v24, v16
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vnmsac.vx v8, a1, v26
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x3
  csrwi vxrm, 0
  vrsub.vi v4, v29, -8, v0.t
  li a2, 16
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x1
  csrwi vxrm, 0
  vnclipu.wv v24, v8, v16
  li a2, 15
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x5
  csrwi vxrm, 3
  vsmul.vx v16, v24, a1, v0.t
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x1
  csrwi vxrm, 1
  vwsub.wx v4, v3, a1
  li a2, 4
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x21
  csrwi vxrm, 2
  vxor.vx v22, v30, a1
  li a2, 0
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vsra.vx v4, v16, a1
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vsadd.vi v12, v24, -15
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmseq.vi v2, v20, -15
  li a2, 2
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x952d99f7
  csrwi vxrm, 2
  vsub.vv v18, v28, v20
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vadd.vv v28, v12, v14
  li a2, 5
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vwsubu.wx v23, v6, a1
  li a2, 9
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x194ca67d
  csrwi vxrm, 1
  vwsub.wx v28, v18, a1, v0.t
  li a2, 5
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xd06ae587
  csrwi vxrm, 3
  vasubu.vx v24, v6, a1, v0.t
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x7
  csrwi vxrm, 2
  vxor.vi v16, v8, -9
  li a2, 29
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vmulh.vx v16, v8, a1
  li a2, 2
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x2
  csrwi vxrm, 2
  vwsubu.vv v13, v22, v3, v0.t
  li a2, 5
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmsle.vi v16, v1, 7
  li a2, 22
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xfffffffe
  csrwi vxrm, 3
  vssrl.vi v24, v16, 30, v0.t
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vwsub.wx v20, v16, a1, v0.t
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xa456a270
  csrwi vxrm, 0
  vdiv.vx v10, v16, a1
  li a2, 7
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x35646533
  csrwi vxrm, 1
  vmv1r.v v25, v23
  li a2, 0
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x3
  csrwi vxrm, 2
  vzext.vf2 v10, v15
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x27
  csrwi vxrm, 3
  vssub.vx v13, v7, a1, v0.t
  li a2, 0
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x1c
  csrwi vxrm, 0
  vmseq.vi v12, v16, -7
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vmv4r.v v28, v12
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vmaxu.vx v4, v24, a1
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0xe2601e08
  csrwi vxrm, 3
  vsadd.vi v24, v23, -13, v0.t
  li a2, 0
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0xc8ff89b3
  csrwi vxrm, 3
  vrsub.vx v7, v10, a1, v0.t
  li a2, 6
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xfffffffe
  csrwi vxrm, 2
  vssra.vi v12, v20, 2, v0.t
  li a2, 2
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vrsub.vx v27, v15, a1, v0.t
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xe
  csrwi vxrm, 0
  vwsubu.vv v8, v2, v30, v0.t
  li a2, 5
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x86f71912
  csrwi vxrm, 1
  vmv.v.v v12, v16
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x1f
  csrwi vxrm, 1
  vwmaccsu.vx v3, a1, v26, v0.t
  li a2, 12
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vwmulsu.vx v12, v6, a1
  li a2, 3
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x28
  csrwi vxrm, 0
  vmsltu.vx v27, v20, a1, v0.t
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 3
  vwsub.vx v30, v4, a1
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vmseq.vi v28, v29, 7
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vsaddu.vi v8, v16, -3, v0.t
  li a2, 8
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x24
  csrwi vxrm, 1
  vsmul.vx v8, v13, a1
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x4
  csrwi vxrm, 3
  vwsub.wv v19, v17, v16
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xe
  csrwi vxrm, 0
  vmsleu.vi v6, v17, -3, v0.t
  li a2, 2
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vmsleu.vv v7, v12, v31, v0.t
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vdivu.vv v29, v26, v19, v0.t
  li a2, 17
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x14
  csrwi vxrm, 1
  vmaxu.vx v12, v16, a1, v0.t
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vzext.vf4 v12, v26
  li a2, 6
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vsmul.vx v16, v8, a1, v0.t
  li a2, 1
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vwaddu.wv v13, v1, v15
  li a2, 7
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x16
  csrwi vxrm, 0
  vasubu.vx v16, v12, a1
  li a2, 3
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vmsne.vv v29, v30, v20
  li a2, 7
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x14
  csrwi vxrm, 1
  vsrl.vx v6, v28, a1
  li a2, 60
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 1
  vssub.vx v12, v28, a1
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vadd.vx v12, v30, a1
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vsll.vv v31, v19, v15, v0.t
  li a2, 6
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xfffffffb
  csrwi vxrm, 0
  vrem.vx v30, v18, a1
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vwmaccu.vx v13, a1, v19
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xc
  csrwi vxrm, 1
  vwmulu.vx v4, v25, a1
  li a2, 9
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vwmulu.vv v12, v30, v27, v0.t
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vzext.vf2 v22, v18
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x19
  csrwi vxrm, 1
  vmv4r.v v20, v8
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x0
  csrwi vxrm, 2
  vnclip.wv v30, v8, v12
  li a2, 0
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x4
  csrwi vxrm, 1
  vnmsac.vx v4, a1, v30
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x5
  csrwi vxrm, 1
  vsext.vf4 v28, v11, v0.t
  li a2, 36
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xc
  csrwi vxrm, 1
  vmulhsu.vx v8, v24, a1
  li a2, 0
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x2
  csrwi vxrm, 0
  vwmulsu.vv v30, v21, v3
  li a2, 27
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vmadc.vx v16, v8, a1
  li a2, 2
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmsgtu.vx v26, v8, a1
  li a2, 31
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vmadd.vx v14, a1, v12
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x2
  csrwi vxrm, 0
  vmsgt.vx v2, v7, a1, v0.t
  li a2, 18
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vssub.vv v20, v26, v2
  li a2, 94
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x596f2b64
  csrwi vxrm, 1
  vsaddu.vx v8, v24, a1
  li a2, 31
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xcbe18ccf
  csrwi vxrm, 0
  vmseq.vx v5, v20, a1, v0.t
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x5135c190
  csrwi vxrm, 2
  vnmsac.vx v4, a1, v8
  li a2, 23
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x20
  csrwi vxrm, 2
  vmerge.vvm v16, v8, v24, v0
  li a2, 1
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x1e
  csrwi vxrm, 2
  vasub.vx v25, v16, a1, v0.t
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x4
  csrwi vxrm, 2
  vaaddu.vv v24, v16, v8
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vasub.vx v26, v18, a1, v0.t
  li a2, 58
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vsext.vf2 v24, v8
  li a2, 1
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vsra.vx v17, v11, a1
  li a2, 1
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x13
  csrwi vxrm, 1
  vxor.vv v28, v7, v3, v0.t
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xfffffffc
  csrwi vxrm, 0
  vsaddu.vx v8, v24, a1, v0.t
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vdiv.vx v17, v31, a1
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vmslt.vv v4, v17, v24
  li a2, 10
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vadd.vx v16, v20, a1
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x336e6b51
  csrwi vxrm, 1
  vsbc.vvm v16, v20, v4, v0
  li a2, 56
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vmslt.vx v5, v8, a1
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmacc.vx v26, a1, v5, v0.t
  li a2, 1
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vaaddu.vx v14, v24, a1
  li a2, 7
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xd7614a30
  csrwi vxrm, 0
  vand.vx v14, v22, a1
  li a2, 12
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xfffffffb
  csrwi vxrm, 2
  vwaddu.wv v10, v4, v22
  li a2, 6
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x14
  csrwi vxrm, 1
  vdiv.vx v10, v11, a1
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xe
  csrwi vxrm, 0
  vaaddu.vx v12, v20, a1, v0.t
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0xe88966e3
  csrwi vxrm, 1
  vmadc.vxm v13, v27, a1, v0
  li a2, 15
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x118d101a
  csrwi vxrm, 3
  vzext.vf4 v4, v24, v0.t
  li a2, 0
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vwmaccsu.vx v9, a1, v11, v0.t
  li a2, 0
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x13
  csrwi vxrm, 1
  vand.vv v8, v16, v24, v0.t
  li a2, 2
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 1
  vnclip.wi v4, v8, 14
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vmv1r.v v28, v13
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x8
  csrwi vxrm, 0
  vssub.vx v28, v11, a1
  li a2, 31
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x4
  csrwi vxrm, 3
  vwadd.vx v20, v10, a1
  li a2, 10
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x24
  csrwi vxrm, 1
  vxor.vv v3, v8, v18
  li a2, 1
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vmsltu.vv v31, v8, v16, v0.t
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vmerge.vim v27, v29, 7, v0
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x3a94de70
  csrwi vxrm, 2
  vwaddu.wx v4, v8, a1
  li a2, 2
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x830c14d4
  csrwi vxrm, 1
  vnclipu.wx v19, v6, a1
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xf5de29c7
  csrwi vxrm, 2
  vzext.vf4 v2, v21, v0.t
  li a2, 6
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmv1r.v v19, v16
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 2
  vsmul.vv v1, v16, v30, v0.t
  li a2, 2
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x1c
  csrwi vxrm, 1
  vmv4r.v v8, v12
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x27
  csrwi vxrm, 3
  vmin.vx v8, v28, a1
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vssubu.vx v3, v17, a1
  li a2, 23
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vwmul.vv v24, v16, v12, v0.t
  li a2, 0
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vwsub.vx v2, v8, a1
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x2
  csrwi vxrm, 0
  vdivu.vv v2, v10, v3, v0.t
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vssub.vx v8, v30, a1
  li a2, 12
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vwmacc.vx v24, a1, v8, v0.t
  li a2, 15
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x27
  csrwi vxrm, 2
  vmv.v.i v6, -3
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xb4340077
  csrwi vxrm, 2
  vmadc.vi v8, v12, -15
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xecf33b41
  csrwi vxrm, 1
  vnmsac.vx v28, a1, v20
  li a2, 0
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x1
  csrwi vxrm, 2
  vmslt.vv v18, v13, v30, v0.t
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 3
  vmerge.vim v24, v4, -15, v0
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vmv8r.v v24, v8
  li a2, 3
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vwmulu.vx v16, v4, a1, v0.t
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x9530adcb
  csrwi vxrm, 1
  vnsra.wi v11, v6, 26
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vnmsac.vv v13, v4, v9, v0.t
  li a2, 30
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x3cd6a48b
  csrwi vxrm, 0
  vwadd.wv v24, v4, v28, v0.t
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vmv.v.v v20, v16
  li a2, 11
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xdb208979
  csrwi vxrm, 2
  vmsltu.vx v4, v16, a1, v0.t
  li a2, 128
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vadd.vi v24, v8, 8, v0.t
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x6e50a982
  csrwi vxrm, 2
  vsbc.vvm v28, v8, v16, v0
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x1e
  csrwi vxrm, 2
  vmsbc.vxm v14, v30, a1, v0
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xd
  csrwi vxrm, 2
  vwmacc.vv v16, v28, v4
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x46a8a51c
  csrwi vxrm, 3
  vsaddu.vv v8, v4, v24
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vssubu.vv v8, v10, v18
  li a2, 2
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vnclip.wi v4, v1, 23
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x1
  csrwi vxrm, 2
  vmv4r.v v20, v4
  li a2, 1
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 3
  vwmulsu.vv v28, v10, v16, v0.t
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmadd.vv v14, v24, v28
  li a2, 128
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x13
  csrwi vxrm, 2
  vmsltu.vx v16, v8, a1
  li a2, 0
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmv2r.v v6, v12
  li a2, 29
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vwsubu.wx v24, v8, a1
  li a2, 0
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vsll.vi v8, v24, 0
  li a2, 1
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x1c
  csrwi vxrm, 1
  vssubu.vx v28, v26, a1, v0.t
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vzext.vf2 v8, v20
  li a2, 12
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x19
  csrwi vxrm, 0
  vnclipu.wi v28, v16, 31, v0.t
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vwaddu.vx v10, v27, a1, v0.t
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xfffffffb
  csrwi vxrm, 0
  vdivu.vv v24, v16, v8, v0.t
  li a2, 10
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vmax.vx v16, v28, a1, v0.t
  li a2, 23
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vadd.vi v8, v16, -4, v0.t
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vaadd.vx v24, v28, a1
  li a2, 4
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vmulh.vx v8, v6, a1
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x42e55676
  csrwi vxrm, 3
  vor.vi v14, v10, -7, v0.t
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x2
  csrwi vxrm, 2
  vmadd.vx v6, a1, v16, v0.t
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xa4e8bd4
  csrwi vxrm, 3
  vminu.vx v28, v30, a1
  li a2, 7
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vwmulu.vx v24, v13, a1, v0.t
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x1e
  csrwi vxrm, 1
  vmulhsu.vv v24, v8, v16
  li a2, 31
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xfffffffb
  csrwi vxrm, 1
  vmv1r.v v25, v5
  li a2, 0
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vadc.vxm v3, v24, a1, v0
  li a2, 2
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vnclipu.wx v8, v7, a1
  li a2, 19
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vmseq.vv v17, v12, v8
  li a2, 29
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vsmul.vx v8, v24, a1
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vmv2r.v v16, v8
  li a2, 5
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x485d2ff3
  csrwi vxrm, 3
  vaadd.vx v20, v8, a1
  li a2, 1
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vremu.vv v11, v15, v8, v0.t
  li a2, 2
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmerge.vvm v18, v29, v14, v0
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xff96cca0
  csrwi vxrm, 2
  vand.vi v8, v16, -4, v0.t
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0xb137e0b0
  csrwi vxrm, 3
  vmslt.vx v27, v16, a1
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xa
  csrwi vxrm, 2
  vmsgt.vx v30, v16, a1
  li a2, 1
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x2
  csrwi vxrm, 3
  vwaddu.vx v24, v5, a1
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x16
  csrwi vxrm, 3
  vaadd.vv v28, v26, v4
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xd5826491
  csrwi vxrm, 3
  vnmsac.vx v10, a1, v24, v0.t
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 2
  vsext.vf2 v24, v2, v0.t
  li a2, 1
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vnclipu.wi v4, v11, 2, v0.t
  li a2, 0
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vwmul.vv v20, v26, v18
  li a2, 6
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x26
  csrwi vxrm, 2
  vmseq.vv v9, v13, v1, v0.t
  li a2, 28
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x19
  csrwi vxrm, 3
  vmsbc.vvm v25, v12, v30, v0
  li a2, 1
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xb1f965ed
  csrwi vxrm, 0
  vwmaccu.vx v20, a1, v15, v0.t
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x11
  csrwi vxrm, 0
  vwaddu.wv v16, v24, v4
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x8f664a7d
  csrwi vxrm, 2
  vadc.vim v31, v29, 11, v0
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x1d
  csrwi vxrm, 0
  vmsleu.vi v22, v21, -12
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x84419a74
  csrwi vxrm, 3
  vmv2r.v v12, v20
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x13
  csrwi vxrm, 2
  vremu.vx v23, v17, a1, v0.t
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x44071c92
  csrwi vxrm, 3
  vxor.vv v20, v8, v24
  li a2, 13
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 3
  vwmulsu.vv v16, v4, v26
  li a2, 128
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x3
  csrwi vxrm, 3
  vmulh.vv v8, v16, v24, v0.t
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vwadd.vv v8, v20, v28, v0.t
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vmul.vv v26, v13, v17, v0.t
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vzext.vf2 v31, v11, v0.t
  li a2, 7
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vzext.vf2 v24, v10, v0.t
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmsleu.vi v9, v24, -16
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x1a
  csrwi vxrm, 3
  vmul.vv v12, v18, v5
  li a2, 0
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vsra.vi v6, v2, 19
  li a2, 14
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vwmaccu.vx v24, a1, v20
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x12
  csrwi vxrm, 1
  vnsra.wx v6, v10, a1
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vwaddu.wx v24, v16, a1, v0.t
  li a2, 3
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x4d084db8
  csrwi vxrm, 0
  vsub.vx v29, v25, a1
  li a2, 3
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vssubu.vx v10, v19, a1
  li a2, 6
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x2
  csrwi vxrm, 2
  vwaddu.vx v12, v29, a1
  li a2, 3
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xa34b7ffa
  csrwi vxrm, 3
  vdiv.vv v27, v25, v1, v0.t
  li a2, 1
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vsadd.vx v16, v29, a1
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vsext.vf4 v26, v3, v0.t
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x9b2162c5
  csrwi vxrm, 2
  vwmulu.vv v6, v29, v7, v0.t
  la t0, tohost
  li t1, 1
  sw t1, 0(t0)
1: j 1b
.section .data
.align 6
.globl tohost
tohost: .dword 0
.globl fromhost
fromhost: .dword 0
.align 4
data:
  .word 0x2265b1f5
  .word 0x91b7584a
  .word 0xd8f16adf
  .word 0xcd613e30
  .word 0xc386bbc4
  .word 0x1027c4d1
  .word 0x414c343c
  .word 0x1e2feb89
  .word 0x7ed4d57b
  .word 0xc2ce6f44
  .word 0x7311d8a3
  .word 0x78e51061
  .word 0xa6cecc1b
  .word 0x612e7696
  .word 0xc9e9c616
  .word 0x35bf992d
  .word 0x18072e8c
  .word 0x7ce42c82
  .word 0x0741c7a8
  .word 0xe4b06ce6
  .word 0xd5f4b3b2
  .word 0x63ca828d
  .word 0x6ec9d286
  .word 0x9b810e76
  .word 0xc324c985
  .word 0xc4647159
  .word 0x008a05a6
  .word 0xb2221a58
  .word 0x7204e52d
  .word 0x442e3d43
  .word 0xb8b6d8fe
  .word 0xcd447e35
  .word 0x3a902931
  .word 0x9755d4c1
  .word 0xf1fd42a2
  .word 0x1a2b8f1f
  .word 0xe6c3f339
  .word 0x51431193
  .word 0x07d4bedc
  .word 0x05b6e6e3
  .word 0x06839eb9
  .word 0xa648a7dd
  .word 0x8a9a021e
  .word 0x025b413f
  .word 0xf06c144a
  .word 0xe1988ad9
  .word 0x619699cf
  .word 0xafbd67f9
  .word 0x37730edf
  .word 0xf8130c42
  .word 0x6c0fd4f5
  .word 0xb9d179e0
  .word 0x076f3787
  .word 0x8712b8bc
  .word 0x38c0c8fd
  .word 0xc381e88f
  .word 0x701966a0
  .word 0xf06d3fef
  .word 0x7eed8d14
  .word 0x8d88348a
  .word 0x3bab6c39
  .word 0x587fd280
  .word 0x3b1a11df
  .word 0xad45f23d
  .word 0x380208a9
  .word 0xc2cd789a
  .word 0x75a89294
  .word 0xf3c64af7
  .word 0x4a2f20aa
  .word 0xed2f89d9
  .word 0x05805975
  .word 0x6a8ac4ba
  .word 0xd66b829e
  .word 0xea90a8f0
  .word 0x8e73ca47
  .word 0xec148cb4
  .word 0xa46d6753
  .word 0x19999e3f
  .word 0x2f978d87
  .word 0xa11d459a
  .word 0xfe175330
  .word 0xb94067ed
  .word 0xdc2574bd
  .word 0x4be03db0
  .word 0x1ef2a4f0
  .word 0xbe3edc0a
  .word 0x552b82f6
  .word 0xe5446dd4
  .word 0xb8b333a8
  .word 0xf9270f4e
  .word 0xb610a9f7
  .word 0x803468b6
  .word 0xefba91fc
  .word 0xf79b17ae
  .word 0x6c0f3459
  .word 0x81f9c1f6
  .word 0xd47d380d
  .word 0xe901e35c
  .word 0xab99254a
  .word 0x3099fdf5
  .word 0x4da98f1d
  .word 0x48beab13
  .word 0x966baea1
  .word 0xf9341c68
  .word 0xe1ea24c4
  .word 0x7fd63116
  .word 0xd8a064df
  .word 0xf0dfb4a5
  .word 0x815a47c5
  .word 0x64b2d2bc
  .word 0x96c8da19
  .word 0xda711448
  .word 0x08d6af57
  .word 0x7af027bc
  .word 0x3e2434e3
  .word 0xbe6521cc
  .word 0xcc22af58
  .word 0x677f6cbd
  .word 0x6a107b75
  .word 0xaa2ca1af
  .word 0x2c4a3698
  .word 0x5dfbd3d1
  .word 0x8c7e134f
  .word 0xe1fab9d7
  .word 0xb3fa7aa7
  .word 0xc69d4bd8
  .word 0xacab1a6b
  .word 0xbcfbb050
