rtl/common/bkn_lzc.sv
rtl/common/bkn_ram_1rw.sv
rtl/common/bkn_ram_regfile.sv
rtl/common/bkn_ram_1r1w.sv
rtl/common/bkn_ram_1r1w_mask.sv
rtl/common/bkn_fifo.sv
rtl/common/bkn_skid.sv
rtl/common/bkn_abort_stage.sv
rtl/common/bkn_arb_rr.sv
rtl/common/bkn_arb_age.sv
rtl/common/bkn_fp_add_align.sv
rtl/common/bkn_fp_add_round.sv
rtl/common/bkn_fp_mul_product.sv
rtl/common/bkn_fp_mul_round.sv
rtl/common/bkn_fp_add_split.sv
rtl/common/bkn_fp_mul_split.sv
rtl/common/bkn_f16_add.sv
rtl/common/bkn_f16_mul.sv
rtl/common/bkn_fp_lt.sv
rtl/common/bkn_f16_lt.sv
rtl/common/bkn_f16_minmax.sv
rtl/common/bkn_f32_to_f16.sv
rtl/common/bkn_unorm_to_f16.sv
rtl/common/bkn_f16_to_unorm.sv
rtl/common/bkn_i64_to_f32.sv
rtl/common/bkn_f32_add.sv
rtl/common/bkn_f32_mul.sv
rtl/common/bkn_f32_recip.sv
rtl/common/bkn_depth_sum.sv
