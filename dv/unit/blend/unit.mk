# Blend lane

BLEND_FILES := rtl/bkn_pkg.sv $(shell cat rtl/common.f) rtl/bkn_tile_buffer_pkg.sv rtl/bkn_blend_pixel.sv rtl/bkn_blend_f32.sv \
  rtl/bkn_blend.sv dv/unit/blend/tb_blend_pkg.sv dv/tb/bkn_tb_model_pkg.sv dv/unit/blend/tb_blend.sv

UNIT_TESTS += blend_landing
blend_landing_TOP   := tb_blend
blend_landing_FILES := $(BLEND_FILES)
blend_landing_ARGS  := +seed_name=blend_rgba8_single +mode=landing +beats=6000

UNIT_TESTS += blend_mixed
blend_mixed_TOP   := tb_blend
blend_mixed_FILES := $(BLEND_FILES)
blend_mixed_ARGS  := +seed_name=blend_every_format +mode=mixed +beats=8000

UNIT_TESTS += blend_forward
blend_forward_TOP   := tb_blend
blend_forward_FILES := $(BLEND_FILES)
blend_forward_ARGS  := +seed_name=blend_back_to_back +mode=forward +beats=8000

UNIT_TESTS += blend_sparse
blend_sparse_TOP   := tb_blend
blend_sparse_FILES := $(BLEND_FILES)
blend_sparse_ARGS  := +seed_name=blend_idle_gaps +mode=sparse +beats=3000

UNIT_TESTS += blend_r32f
blend_r32f_TOP   := tb_blend
blend_r32f_FILES := $(BLEND_FILES)
blend_r32f_ARGS  := +seed_name=blend_r32f_fp32 +mode=mixed +beats=6000 +r32f_blend

UNIT_TESTS += blend_disjoint
blend_disjoint_TOP   := tb_blend
blend_disjoint_FILES := $(BLEND_FILES)
blend_disjoint_ARGS  := +seed_name=blend_disjoint_back_to_back +mode=disjoint +beats=9000 +r32f_blend

BLEND_TESTS := blend_landing blend_mixed blend_forward blend_sparse blend_r32f blend_disjoint
$(foreach test,$(BLEND_TESTS),$(eval $(test)_EXTRA = -Idv/model $$(BUILD)/model/libbkn_model.a))
$(addprefix test-,$(BLEND_TESTS)): $(BUILD)/model/libbkn_model.a
