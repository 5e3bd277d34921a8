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
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x22
  csrwi vxrm, 2
  vrgatherei16.vv v16, v12, v24, v0.t
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x4
  csrwi vxrm, 3
  vmacc.vv v16, v12, v30, v0.t
  li a2, 15
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x8cfe5cd1
  csrwi vxrm, 0
  vwmul.vx v24, v4, a1
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vrsub.vi v6, v10, -12, v0.t
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vmsltu.vx v14, v8, a1, v0.t
  li a2, 7
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xd12982e4
  csrwi vxrm, 1
  vmerge.vxm v2, v26, a1, v0
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x5
  csrwi vxrm, 3
  vwmaccu.vx v8, a1, v20
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x1
  csrwi vxrm, 1
  vwaddu.vv v1, v19, v31
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xde26e655
  csrwi vxrm, 1
  viota.m v4, v9, v0.t
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vssrl.vi v24, v16, 1, v0.t
  li a2, 5
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x36891eeb
  csrwi vxrm, 2
  vrsub.vx v30, v29, a1, v0.t
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 2
  vredxor.vs v20, v18, v30, v0.t
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 2
  vwadd.wx v2, v15, a1
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xfffffffc
  csrwi vxrm, 0
  vmulhsu.vv v31, v9, v13
  li a2, 3
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vzext.vf2 v7, v9, v0.t
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vnclipu.wx v12, v4, a1, v0.t
  li a2, 0
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vcompress.vm v13, v3, v4
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vsext.vf4 v20, v7
  li a2, 1
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x5
  csrwi vxrm, 1
  vmsgtu.vx v13, v10, a1
  li a2, 39
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xfffffffc
  csrwi vxrm, 1
  vmv1r.v v8, v1
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xbaaad651
  csrwi vxrm, 2
  vfirst.m a3, v16
  li a2, 42
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x20
  csrwi vxrm, 1
  vmv.s.x v27, a1
  li a2, 3
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 2
  vmv.s.x v6, a1
  li a2, 4
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x1
  csrwi vxrm, 3
  vsext.vf2 v28, v18, v0.t
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xa57d041e
  csrwi vxrm, 2
  vsub.vx v19, v5, a1, v0.t
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x66ad51fd
  csrwi vxrm, 3
  vsbc.vvm v2, v8, v22, v0
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vsext.vf4 v2, v5
  li a2, 4
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vsadd.vi v20, v3, -6, v0.t
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xfffffffe
  csrwi vxrm, 3
  vadc.vim v24, v16, -13, v0
  li a2, 1
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0xa0e20045
  csrwi vxrm, 0
  vmacc.vv v15, v8, v29
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x27
  csrwi vxrm, 3
  viota.m v4, v26, v0.t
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
  li a2, 42
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vfirst.m a3, v4, v0.t
  li a2, 5
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vrgatherei16.vv v15, v21, v24
  li a2, 0
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x0
  csrwi vxrm, 3
  vssub.vv v24, v8, v16, v0.t
  li a2, 7
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xfffffffc
  csrwi vxrm, 2
  vslide1down.vx v26, v23, a1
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
  li a2, 2
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x2
  csrwi vxrm, 2
  vmorn.mm v17, v6, v5
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xc05a32a3
  csrwi vxrm, 2
  vmnor.mm v4, v9, v15
  li a2, 0
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x26
  csrwi vxrm, 3
  vmv1r.v v23, v17
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xb
  csrwi vxrm, 1
  vmv.x.s a3, v15
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vmulhsu.vv v19, v4, v8
  li a2, 3
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x25
  csrwi vxrm, 1
  vmin.vv v29, v27, v25
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vrgatherei16.vv v15, v22, v29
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
  li a2, 20
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xfffffffe
  csrwi vxrm, 2
  vmand.mm v17, v27, v13
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x3
  csrwi vxrm, 1
  vssra.vx v7, v13, a1
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x5
  csrwi vxrm, 3
  vssubu.vx v10, v14, a1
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
  li a1, 0xefbffa3d
  csrwi vxrm, 3
  vmand.mm v15, v9, v28
  li a2, 25
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vmorn.mm v1, v7, v29
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vwsubu.wx v8, v24, a1
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vredmax.vs v13, v22, v26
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
  vredxor.vs v28, v16, v22, v0.t
  li a2, 4
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xfd2cf1a3
  csrwi vxrm, 2
  vfirst.m a3, v8, v0.t
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x3
  csrwi vxrm, 1
  vsadd.vx v31, v14, a1, v0.t
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vnsrl.wx v18, v8, a1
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
  li a1, 0x80000000
  csrwi vxrm, 0
  vmsbf.m v11, v13, v0.t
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
  li a2, 2
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xaab89a16
  csrwi vxrm, 1
  vmsif.m v24, v18, v0.t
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
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xdf3b2f48
  csrwi vxrm, 3
  vredmin.vs v9, v24, v22
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vmor.mm v11, v23, v4
  li a2, 8
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vsadd.vv v24, v8, v16
  li a2, 24
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vwaddu.wx v20, v16, a1
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmsof.m v5, v18, v0.t
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vmsbf.m v30, v6
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vredsum.vs v8, v27, v2
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x1e7ce857
  csrwi vxrm, 0
  vssubu.vv v18, v4, v23
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vmv.x.s a3, v20
  li a2, 15
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x1
  csrwi vxrm, 3
  vmadc.vx v23, v16, a1
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vremu.vx v9, v10, a1, v0.t
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x8
  csrwi vxrm, 0
  vmv8r.v v24, v8
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x32226707
  csrwi vxrm, 0
  vaadd.vx v2, v26, a1, v0.t
  li a2, 3
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmulhsu.vx v8, v24, a1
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
  li a2, 128
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x1
  csrwi vxrm, 2
  vrgather.vi v24, v8, 0
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x23
  csrwi vxrm, 2
  vredsum.vs v13, v10, v19
  li a2, 0
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x1
  csrwi vxrm, 1
  vmax.vv v4, v8, v12
  li a2, 4
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x21
  csrwi vxrm, 2
  viota.m v11, v30
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xe81b04e3
  csrwi vxrm, 0
  vsll.vx v16, v24, a1, v0.t
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xc90c7bc
  csrwi vxrm, 2
  vrgatherei16.vv v26, v6, v22
  li a2, 47
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xfffffffb
  csrwi vxrm, 0
  vnclipu.wi v4, v16, 2
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vmulhu.vv v12, v16, v8
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vmsbc.vxm v20, v12, a1, v0
  li a2, 5
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vredmax.vs v29, v10, v16
  li a2, 34
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x194ca67d
  csrwi vxrm, 1
  vmin.vv v24, v8, v16, v0.t
  li a2, 0
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xd06ae587
  csrwi vxrm, 3
  vmv4r.v v24, v8
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x7
  csrwi vxrm, 2
  vasub.vv v16, v8, v24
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
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x2
  csrwi vxrm, 3
  vredsum.vs v6, v16, v27
  li a2, 17
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xfffffffb
  csrwi vxrm, 3
  vmv.x.s a3, v29
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmul.vv v24, v8, v16
  li a2, 40
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vmorn.mm v23, v3, v12
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x1
  csrwi vxrm, 1
  vadc.vim v1, v22, 5, v0
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xed590374
  csrwi vxrm, 3
  vredminu.vs v20, v4, v25, v0.t
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xfd50ad1f
  csrwi vxrm, 3
  vwsub.vv v16, v8, v12, v0.t
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x7d5ca2ed
  csrwi vxrm, 2
  vand.vx v16, v8, a1
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vmandn.mm v2, v5, v22
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xfa7f335f
  csrwi vxrm, 3
  vsadd.vi v24, v26, -13
  li a2, 3
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x0
  csrwi vxrm, 2
  vsra.vv v10, v20, v19
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x3d145248
  csrwi vxrm, 2
  vssubu.vx v14, v4, a1
  li a2, 2
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vsmul.vv v27, v15, v5, v0.t
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xe
  csrwi vxrm, 0
  vwsubu.vv v8, v2, v30, v0.t
  li a2, 14
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x2
  csrwi vxrm, 2
  vwredsum.vs v15, v26, v30
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x1f
  csrwi vxrm, 1
  vredsum.vs v25, v16, v9
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x2
  csrwi vxrm, 2
  vaaddu.vx v6, v12, a1, v0.t
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xfffffffc
  csrwi vxrm, 1
  vsext.vf2 v12, v23
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x1c
  csrwi vxrm, 0
  vmsltu.vx v22, v6, a1, v0.t
  li a2, 92
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x0
  csrwi vxrm, 2
  vaaddu.vv v24, v8, v16
  li a2, 27
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x0
  csrwi vxrm, 1
  vmulhsu.vv v16, v8, v24, v0.t
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x9
  csrwi vxrm, 2
  vzext.vf2 v20, v17
  li a2, 24
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x5b0a90ec
  csrwi vxrm, 1
  vaadd.vx v8, v16, a1
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x2f172edb
  csrwi vxrm, 1
  vmor.mm v15, v22, v23
  li a2, 3
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xe3c043a9
  csrwi vxrm, 2
  vmsgtu.vi v16, v24, -13, v0.t
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vmadc.vv v16, v12, v24
  li a2, 3
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  viota.m v31, v16, v0.t
  li a2, 0
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vwmul.vv v20, v10, v23
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vwadd.wv v28, v16, v25, v0.t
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
  li a1, 0x15
  csrwi vxrm, 1
  vslide1up.vx v24, v8, a1
  li a2, 58
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x713e7db4
  csrwi vxrm, 0
  vwmulu.vx v8, v28, a1
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xfffffffb
  csrwi vxrm, 3
  vmadc.vv v16, v13, v10
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xc6959f0c
  csrwi vxrm, 1
  vmv8r.v v16, v24
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vwmacc.vx v16, a1, v22
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x1b
  csrwi vxrm, 3
  vslidedown.vi v4, v26, 9, v0.t
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vwmaccsu.vv v28, v10, v26, v0.t
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vmslt.vv v31, v22, v18
  li a2, 15
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x19
  csrwi vxrm, 1
  vrgather.vx v28, v20, a1, v0.t
  li a2, 23
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xb
  csrwi vxrm, 2
  vslide1up.vx v12, v20, a1, v0.t
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vmacc.vx v2, a1, v28
  li a2, 2
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vmaxu.vx v7, v6, a1
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x0
  csrwi vxrm, 1
  vaaddu.vv v1, v13, v27
  li a2, 128
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 1
  vmslt.vv v7, v16, v8
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xc
  csrwi vxrm, 0
  vnsrl.wi v10, v24, 19
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vminu.vv v14, v12, v26
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x8c8b222d
  csrwi vxrm, 1
  vmv8r.v v8, v16
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xd1a19f05
  csrwi vxrm, 2
  vwsub.vx v14, v5, a1
  li a2, 2
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x85ede3a4
  csrwi vxrm, 0
  vwsub.vx v27, v29, a1
  li a2, 2
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x1b
  csrwi vxrm, 3
  vrgather.vi v26, v28, 4, v0.t
  li a2, 51
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xfffffffe
  csrwi vxrm, 3
  vdiv.vv v28, v24, v12
  li a2, 48
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x5adbb712
  csrwi vxrm, 0
  vwmacc.vv v24, v8, v16, v0.t
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x4c58dfb6
  csrwi vxrm, 2
  vmaxu.vx v24, v16, a1
  li a2, 18
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vwadd.vx v24, v16, a1
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vredxor.vs v5, v4, v19, v0.t
  li a2, 32
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vmadc.vv v18, v8, v30
  li a2, 1
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vwsub.wv v20, v16, v18
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0xfffffffc
  csrwi vxrm, 1
  vmv4r.v v8, v24
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x12
  csrwi vxrm, 2
  vmseq.vv v2, v31, v1, v0.t
  li a2, 5
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vwmulsu.vx v16, v28, a1, v0.t
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vmslt.vv v4, v17, v24
  li a2, 10
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vwredsum.vs v18, v30, v1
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
  vredmax.vs v23, v13, v1
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vdivu.vv v24, v8, v16
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xc4f83b9a
  csrwi vxrm, 2
  vredor.vs v10, v3, v20, v0.t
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
  li a2, 115
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x118d101a
  csrwi vxrm, 3
  vredmin.vs v20, v8, v24, v0.t
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vwmulsu.vv v2, v1, v30
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x4de1dd09
  csrwi vxrm, 0
  vsub.vx v7, v22, a1
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x1
  csrwi vxrm, 1
  vmadc.vx v27, v18, a1
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x22
  csrwi vxrm, 0
  vwadd.vv v18, v9, v13
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 0
  vwsubu.wx v20, v4, a1
  li a2, 0
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x2
  csrwi vxrm, 0
  vmsbc.vxm v5, v24, a1, v0
  li a2, 7
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vaadd.vx v8, v24, a1, v0.t
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmand.mm v26, v4, v29
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vxor.vi v8, v16, -10, v0.t
  li a2, 56
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vmv4r.v v12, v20
  li a2, 24
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x998f1a55
  csrwi vxrm, 3
  vcpop.m a3, v2
  li a2, 60
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x74647e94
  csrwi vxrm, 0
  vmxor.mm v27, v19, v17
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x13
  csrwi vxrm, 3
  vmor.mm v31, v17, v9
  li a2, 3
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x20
  csrwi vxrm, 2
  vadc.vxm v24, v3, a1, v0
  li a2, 7
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x9001b664
  csrwi vxrm, 0
  vwmaccsu.vx v16, a1, v4
  li a2, 22
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x15
  csrwi vxrm, 0
  vzext.vf4 v8, v24, v0.t
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x2
  csrwi vxrm, 0
  vnmsac.vv v27, v8, v14, v0.t
  li a2, 32
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vmv.x.s a3, v15
  li a2, 27
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 2
  vmv4r.v v16, v28
  li a2, 25
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x3
  csrwi vxrm, 2
  vdivu.vx v4, v28, a1, v0.t
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x7
  csrwi vxrm, 3
  vwsubu.wx v4, v12, a1, v0.t
  li a2, 4
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x1e
  csrwi vxrm, 3
  vmax.vx v8, v24, a1, v0.t
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmulhsu.vx v6, v5, a1
  li a2, 32
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x14
  csrwi vxrm, 1
  vsll.vx v16, v28, a1
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmul.vv v18, v3, v1
  li a2, 8
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vmulhu.vv v3, v20, v22
  li a2, 6
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xb
  csrwi vxrm, 2
  vsrl.vv v24, v16, v8, v0.t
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
  li a2, 11
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0x4
  csrwi vxrm, 0
  vfirst.m a3, v18
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x23
  csrwi vxrm, 2
  vnclipu.wx v13, v18, a1
  li a2, 16
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x44d25af8
  csrwi vxrm, 0
  vor.vi v4, v28, 0
  li a2, 0
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0xfffffffb
  csrwi vxrm, 0
  vwmaccus.vx v9, a1, v15, v0.t
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x27
  csrwi vxrm, 3
  vmv.x.s a3, v12
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xee47044b
  csrwi vxrm, 0
  vmsif.m v3, v1
  li a2, 9
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xe
  csrwi vxrm, 2
  vredsum.vs v4, v20, v31
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x15
  csrwi vxrm, 0
  vredor.vs v23, v28, v16
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xfffffffb
  csrwi vxrm, 2
  vmul.vv v8, v10, v12
  li a2, 16
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vmsof.m v4, v9, v0.t
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x21
  csrwi vxrm, 1
  vmerge.vxm v9, v13, a1, v0
  li a2, 5
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x4
  csrwi vxrm, 2
  vredmaxu.vs v30, v28, v26, v0.t
  li a2, 8
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xb02d6a4f
  csrwi vxrm, 3
  vmslt.vv v11, v20, v12
  li a2, 33
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vredxor.vs v20, v24, v12
  li a2, 4
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 3
  vmor.mm v14, v13, v22
  li a2, 4
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x7961b000
  csrwi vxrm, 1
  vadd.vv v29, v23, v22
  li a2, 2
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vremu.vv v8, v20, v16
  li a2, 0
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vssubu.vx v6, v11, a1
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 0
  vcpop.m a3, v30
  li a2, 0
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 0
  vsext.vf4 v12, v8
  li a2, 1
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x1c
  csrwi vxrm, 1
  vmul.vx v28, v26, a1, v0.t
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
  li a2, 12
  vsetvli t0, a2, e32, m8, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vredand.vs v3, v24, v16, v0.t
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
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0xa29db1a5
  csrwi vxrm, 1
  vrgatherei16.vv v14, v10, v16, v0.t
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
  li a2, 8
  vsetvli t0, a2, e8, m2, tu, mu
  li a1, 0x1e
  csrwi vxrm, 1
  vmsof.m v23, v12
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
  li a2, 3
  vsetvli t0, a2, e8, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 2
  vredxor.vs v6, v23, v20
  li a2, 2
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x1b
  csrwi vxrm, 3
  vdiv.vx v12, v24, a1
  li a2, 15
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vmsleu.vv v15, v7, v20, v0.t
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x5
  csrwi vxrm, 1
  vdivu.vx v22, v30, a1, v0.t
  li a2, 1
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 3
  vremu.vv v11, v15, v8, v0.t
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vrgatherei16.vv v4, v28, v16, v0.t
  li a2, 1
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vmacc.vv v15, v24, v28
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
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 1
  vmxor.mm v18, v3, v15
  li a2, 82
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x16
  csrwi vxrm, 3
  vwredsumu.vs v28, v16, v12
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vsub.vx v24, v8, a1
  li a2, 7
  vsetvli t0, a2, e32, m4, tu, mu
  li a1, 0xf78b2586
  csrwi vxrm, 3
  vmand.mm v31, v23, v2
  li a2, 4
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x58f06c93
  csrwi vxrm, 0
  vwsub.wx v10, v24, a1
  li a2, 34
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmandn.mm v31, v20, v29
  li a2, 6
  vsetvli t0, a2, e16, m1, tu, mu
  li a1, 0x26
  csrwi vxrm, 2
  vwaddu.wv v10, v14, v1, v0.t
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
  li a2, 128
  vsetvli t0, a2, e8, m8, tu, mu
  li a1, 0x27
  csrwi vxrm, 1
  vmorn.mm v6, v3, v31
  li a2, 2
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x3
  csrwi vxrm, 0
  vmv2r.v v14, v22
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xaffa905b
  csrwi vxrm, 3
  vmul.vv v8, v4, v12
  li a2, 21
  vsetvli t0, a2, e16, m4, tu, mu
  li a1, 0x9ee13fa4
  csrwi vxrm, 3
  vredand.vs v17, v28, v16
  li a2, 0
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0x13
  csrwi vxrm, 2
  vmv8r.v v24, v8
  li a2, 1
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 1
  vmsne.vi v30, v15, 12, v0.t
  li a2, 13
  vsetvli t0, a2, e16, m2, tu, mu
  li a1, 0xfffffffd
  csrwi vxrm, 3
  vsll.vv v4, v22, v28
  li a2, 8
  vsetvli t0, a2, e32, m2, tu, mu
  li a1, 0x16
  csrwi vxrm, 3
  viota.m v26, v8, v0.t
  li a2, 1
  vsetvli t0, a2, e32, m1, tu, mu
  li a1, 0x22
  csrwi vxrm, 2
  vadd.vv v24, v5, v4
  li a2, 64
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0x80000000
  csrwi vxrm, 3
  vwadd.wx v16, v24, a1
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
  li a2, 16
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vid.v v16, v0.t
  li a2, 6
  vsetvli t0, a2, e8, m4, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vmulhu.vv v16, v8, v4
  li a2, 64
  vsetvli t0, a2, e16, m8, tu, mu
  li a1, 0xd
  csrwi vxrm, 3
  vredmaxu.vs v22, v24, v10
  li a2, 16
  vsetvli t0, a2, e8, m1, tu, mu
  li a1, 0x12
  csrwi vxrm, 1
  vnsrl.wx v6, v12, a1
  li a2, 4
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 1
  vmsbf.m v20, v13, v0.t
  li a2, 3
  vsetvli t0, a2, e8, mf4, tu, mu
  li a1, 0x4d084db8
  csrwi vxrm, 0
  vwsub.wv v29, v25, v6
  li a2, 3
  vsetvli t0, a2, e16, mf2, tu, mu
  li a1, 0xffffffff
  csrwi vxrm, 2
  vssubu.vx v10, v19, a1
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
