// Constants shared by the vector unit, its element units and the load-store unit.
`ifndef TRI_VEC_DEFS_VH
`define TRI_VEC_DEFS_VH

// REGISTER FILE SHAPE
`define TRI_VLEN                 128
`define TRI_VLENB                16
`define TRI_VEC_LANES            4
`define TRI_VEC_LANE_W           32
`define TRI_VEC_NUM_REGS         32
`define TRI_VEC_REG_W            5
`define TRI_VEC_BYTES            16
`define TRI_VEC_SLOTS            4
`define TRI_VEC_ELEM_MAX         128
`define TRI_VEC_VL_W             8

// INSTRUCTION QUEUE
// The core holds QUEUE_DEPTH dispatch credits for instructions other than loads and stores.
// The queue has one entry per credit and one per vector memory instruction the core may keep
// pending. QUEUE_W numbers the ALU and multiply-divide instructions modulo four.
`define TRI_VEC_QUEUE_DEPTH      4
`define TRI_VEC_QUEUE_W          2
`define TRI_VEC_QUEUE_ENTRIES    8
`define TRI_VEC_QUEUE_ENTRY_W    3
`define TRI_VEC_TAG_W            8

// VTYPE FIELDS
`define TRI_VTYPE_VLMUL_LSB      0
`define TRI_VTYPE_VLMUL_W        3
`define TRI_VTYPE_VSEW_LSB       3
`define TRI_VTYPE_VSEW_W         3
`define TRI_VTYPE_VTA_BIT        6
`define TRI_VTYPE_VMA_BIT        7
`define TRI_VTYPE_VILL_BIT       31

// VLMUL ENCODINGS
`define TRI_VLMUL_1              3'b000
`define TRI_VLMUL_2              3'b001
`define TRI_VLMUL_4              3'b010
`define TRI_VLMUL_8              3'b011
`define TRI_VLMUL_F8             3'b101
`define TRI_VLMUL_F4             3'b110
`define TRI_VLMUL_F2             3'b111

// SEW CODES (vsew field, and the 2-bit code of the element units)
`define TRI_SEW_W                2
`define TRI_SEW_8                2'd0
`define TRI_SEW_16               2'd1
`define TRI_SEW_32               2'd2

// INSTRUCTION FIELDS
`define TRI_VOPCODE_LSB          0
`define TRI_VVD_LSB              7
`define TRI_VFUNCT3_LSB          12
`define TRI_VVS1_LSB             15
`define TRI_VVS2_LSB             20
`define TRI_VVM_BIT              25
`define TRI_VFUNCT6_LSB          26
`define TRI_VMOP_LSB             26
`define TRI_VNF_LSB              29

// MAJOR OPCODES
`define TRI_OPC_OP_V             7'b1010111
`define TRI_OPC_LOAD_FP          7'b0000111
`define TRI_OPC_STORE_FP         7'b0100111

// FUNCT3 CATEGORIES
`define TRI_OPIVV                3'b000
`define TRI_OPFVV                3'b001
`define TRI_OPMVV                3'b010
`define TRI_OPIVI                3'b011
`define TRI_OPIVX                3'b100
`define TRI_OPFVF                3'b101
`define TRI_OPMVX                3'b110
`define TRI_OPCFG                3'b111

// FUNCT6 OF OPIVV, OPIVX, OPIVI
`define TRI_VI_ADD               6'b000000
`define TRI_VI_SUB               6'b000010
`define TRI_VI_RSUB              6'b000011
`define TRI_VI_MINU              6'b000100
`define TRI_VI_MIN               6'b000101
`define TRI_VI_MAXU              6'b000110
`define TRI_VI_MAX               6'b000111
`define TRI_VI_AND               6'b001001
`define TRI_VI_OR                6'b001010
`define TRI_VI_XOR               6'b001011
`define TRI_VI_RGATHER           6'b001100
`define TRI_VI_SLIDEUP           6'b001110
`define TRI_VI_SLIDEDOWN         6'b001111
`define TRI_VI_ADC               6'b010000
`define TRI_VI_MADC              6'b010001
`define TRI_VI_SBC               6'b010010
`define TRI_VI_MSBC              6'b010011
`define TRI_VI_MERGE             6'b010111
`define TRI_VI_MSEQ              6'b011000
`define TRI_VI_MSNE              6'b011001
`define TRI_VI_MSLTU             6'b011010
`define TRI_VI_MSLT              6'b011011
`define TRI_VI_MSLEU             6'b011100
`define TRI_VI_MSLE              6'b011101
`define TRI_VI_MSGTU             6'b011110
`define TRI_VI_MSGT              6'b011111
`define TRI_VI_SADDU             6'b100000
`define TRI_VI_SADD              6'b100001
`define TRI_VI_SSUBU             6'b100010
`define TRI_VI_SSUB              6'b100011
`define TRI_VI_SLL               6'b100101
`define TRI_VI_SMUL_MVNR         6'b100111
`define TRI_VI_SRL               6'b101000
`define TRI_VI_SRA               6'b101001
`define TRI_VI_SSRL              6'b101010
`define TRI_VI_SSRA              6'b101011
`define TRI_VI_NSRL              6'b101100
`define TRI_VI_NSRA              6'b101101
`define TRI_VI_NCLIPU            6'b101110
`define TRI_VI_NCLIP             6'b101111
`define TRI_VI_WREDSUMU          6'b110000
`define TRI_VI_WREDSUM           6'b110001

// FUNCT6 OF OPMVV, OPMVX
`define TRI_VM_REDSUM            6'b000000
`define TRI_VM_REDAND            6'b000001
`define TRI_VM_REDOR             6'b000010
`define TRI_VM_REDXOR            6'b000011
`define TRI_VM_REDMINU           6'b000100
`define TRI_VM_REDMIN            6'b000101
`define TRI_VM_REDMAXU           6'b000110
`define TRI_VM_REDMAX            6'b000111
`define TRI_VM_AADDU             6'b001000
`define TRI_VM_AADD              6'b001001
`define TRI_VM_ASUBU             6'b001010
`define TRI_VM_ASUB              6'b001011
`define TRI_VM_SLIDE1UP          6'b001110
`define TRI_VM_SLIDE1DOWN        6'b001111
`define TRI_VM_WXUNARY0          6'b010000
`define TRI_VM_XUNARY0           6'b010010
`define TRI_VM_MUNARY0           6'b010100
`define TRI_VM_COMPRESS          6'b010111
`define TRI_VM_MANDN             6'b011000
`define TRI_VM_MAND              6'b011001
`define TRI_VM_MOR               6'b011010
`define TRI_VM_MXOR              6'b011011
`define TRI_VM_MORN              6'b011100
`define TRI_VM_MNAND             6'b011101
`define TRI_VM_MNOR              6'b011110
`define TRI_VM_MXNOR             6'b011111
`define TRI_VM_DIVU              6'b100000
`define TRI_VM_DIV               6'b100001
`define TRI_VM_REMU              6'b100010
`define TRI_VM_REM               6'b100011
`define TRI_VM_MULHU             6'b100100
`define TRI_VM_MUL               6'b100101
`define TRI_VM_MULHSU            6'b100110
`define TRI_VM_MULH              6'b100111
`define TRI_VM_MADD              6'b101001
`define TRI_VM_NMSUB             6'b101011
`define TRI_VM_MACC              6'b101101
`define TRI_VM_NMSAC             6'b101111
`define TRI_VM_WADDU             6'b110000
`define TRI_VM_WADD              6'b110001
`define TRI_VM_WSUBU             6'b110010
`define TRI_VM_WSUB              6'b110011
`define TRI_VM_WADDU_W           6'b110100
`define TRI_VM_WADD_W            6'b110101
`define TRI_VM_WSUBU_W           6'b110110
`define TRI_VM_WSUB_W            6'b110111
`define TRI_VM_WMULU             6'b111000
`define TRI_VM_WMULSU            6'b111010
`define TRI_VM_WMUL              6'b111011
`define TRI_VM_WMACCU            6'b111100
`define TRI_VM_WMACC             6'b111101
`define TRI_VM_WMACCUS           6'b111110
`define TRI_VM_WMACCSU           6'b111111

// VS1 FIELD OF THE UNARY GROUPS
`define TRI_VXUN_ZEXT_VF4        5'b00100
`define TRI_VXUN_SEXT_VF4        5'b00101
`define TRI_VXUN_ZEXT_VF2        5'b00110
`define TRI_VXUN_SEXT_VF2        5'b00111
`define TRI_VWXUN_MV_X_S         5'b00000
`define TRI_VWXUN_CPOP           5'b10000
`define TRI_VWXUN_FIRST          5'b10001
`define TRI_VMUN_MSBF            5'b00001
`define TRI_VMUN_MSOF            5'b00010
`define TRI_VMUN_MSIF            5'b00011
`define TRI_VMUN_IOTA            5'b10000
`define TRI_VMUN_ID              5'b10001

// ALU OPERATIONS (decode to the ALU sequencer)
`define TRI_VALU_OP_W            5
`define TRI_VALU_ADD             5'd0
`define TRI_VALU_SUB             5'd1
`define TRI_VALU_RSUB            5'd2
`define TRI_VALU_AND             5'd3
`define TRI_VALU_OR              5'd4
`define TRI_VALU_XOR             5'd5
`define TRI_VALU_SLL             5'd6
`define TRI_VALU_SRL             5'd7
`define TRI_VALU_SRA             5'd8
`define TRI_VALU_MINU            5'd9
`define TRI_VALU_MIN             5'd10
`define TRI_VALU_MAXU            5'd11
`define TRI_VALU_MAX             5'd12
`define TRI_VALU_MERGE           5'd13
`define TRI_VALU_MOVB            5'd14
`define TRI_VALU_MOVA            5'd15
`define TRI_VALU_ADC             5'd16
`define TRI_VALU_SBC             5'd17
`define TRI_VALU_MADC            5'd18
`define TRI_VALU_MSBC            5'd19
`define TRI_VALU_MSEQ            5'd20
`define TRI_VALU_MSNE            5'd21
`define TRI_VALU_MSLTU           5'd22
`define TRI_VALU_MSLT            5'd23
`define TRI_VALU_MSLEU           5'd24
`define TRI_VALU_MSLE            5'd25
`define TRI_VALU_MSGTU           5'd26
`define TRI_VALU_MSGT            5'd27

// OPERAND AND RESULT PLACEMENT OF AN ALU INSTRUCTION
`define TRI_VFORM_W              3
`define TRI_VFORM_NORMAL         3'd0
`define TRI_VFORM_WIDE           3'd1
`define TRI_VFORM_WIDE_W         3'd2
`define TRI_VFORM_NARROW         3'd3
`define TRI_VFORM_EXT2           3'd4
`define TRI_VFORM_EXT4           3'd5
`define TRI_VFORM_MASK           3'd6

// LOAD-STORE UNIT
`define TRI_VLSU_GROUP_REGS      8
`define TRI_VLSU_GROUP_W         1024
`define TRI_VLSU_SLOTS           4
`define TRI_VLSU_SLOT_W          2

// EXECUTION UNITS
`define TRI_VEC_UNIT_W           2
`define TRI_VEC_UNIT_ALU         2'd0
`define TRI_VEC_UNIT_MD          2'd1
`define TRI_VEC_UNIT_PERM        2'd2
`define TRI_VEC_UNIT_VLSU        2'd3

`endif
