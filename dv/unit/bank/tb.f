rtl/mem/tri_secded_enc.v
rtl/mem/tri_secded_dec.v
rtl/mem/tri_amo_alu.v
rtl/mem/tri_bank_resv.v
rtl/mem/tri_bank_wfifo.v
rtl/mem/tri_bank.v
rtl/lib/tri_sram_2048x39.v
rtl/sim/fakeram7_2048x39.v
dv/checkers/tri_bank_checker.sv
dv/checkers/tri_bank_wfifo_checker.sv
dv/checkers/tri_bank_resv_checker.sv
dv/unit/bank/tb_bank.sv
