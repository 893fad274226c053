rtl/bkn_pkg.sv
rtl/common/bkn_lzc.sv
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
rtl/bkn_cmdq_pkg.sv
rtl/bkn_list_reader_pkg.sv
rtl/bkn_list_writer_pkg.sv
rtl/bkn_quad_dispatch_pkg.sv
rtl/bkn_quad_order_pkg.sv
rtl/bkn_raster_pkg.sv
rtl/bkn_tile_buffer_pkg.sv
rtl/bkn_resolve_store_pkg.sv
rtl/bkn_tile_sched_pkg.sv
rtl/bkn_zs_pkg.sv
rtl/bkn_hiz_pkg.sv
rtl/bkn_bin_cross.sv
rtl/bkn_bin_setup.sv
rtl/bkn_blend.sv
rtl/bkn_blend_pixel.sv
rtl/bkn_blend_f32.sv
rtl/bkn_cmdq_abort.sv
rtl/bkn_cmdq.sv
rtl/bkn_list_reader.sv
rtl/bkn_list_reader_chain.sv
rtl/bkn_list_reader_domains.sv
rtl/bkn_list_reader_merge.sv
rtl/bkn_list_reader_out.sv
rtl/bkn_list_writer.sv
rtl/bkn_list_writer_alloc.sv
rtl/bkn_list_writer_cache.sv
rtl/bkn_list_writer_image.sv
rtl/bkn_list_writer_launch.sv
rtl/bkn_list_writer_lines.sv
rtl/bkn_list_writer_records.sv
rtl/bkn_list_writer_retire.sv
rtl/bkn_list_writer_tail.sv
rtl/bkn_mem_port.sv
rtl/bkn_mem_port_read.sv
rtl/bkn_mem_port_write.sv
rtl/bkn_quad_dispatch.sv
rtl/bkn_quad_dispatch_lane.sv
rtl/bkn_quad_order.sv
rtl/bkn_quad_order_lane.sv
rtl/bkn_quad_order_park.sv
rtl/bkn_quad_order_link.sv
rtl/bkn_raster.sv
rtl/bkn_raster_cover.sv
rtl/bkn_raster_lane.sv
rtl/bkn_raster_walk.sv
rtl/bkn_regs.sv
rtl/bkn_resolve_store.sv
rtl/bkn_resolve_store_burst.sv
rtl/bkn_resolve_store_ports.sv
rtl/bkn_resolve_store_engine.sv
rtl/bkn_resolve_store_assembly.sv
rtl/bkn_resolve_store_beats.sv
rtl/bkn_resolve_store_average.sv
rtl/bkn_tile_buffer.sv
rtl/bkn_tile_buffer_bank.sv
rtl/bkn_tile_buffer_ram.sv
rtl/bkn_tile_load.sv
rtl/bkn_tile_overlap.sv
rtl/bkn_tile_sched_slots.sv
rtl/bkn_tile_sched_hold.sv
rtl/bkn_tile_sched.sv
rtl/bkn_tile_sched_walk.sv
rtl/bkn_tile_sched_scan.sv
rtl/bkn_tri_setup.sv
rtl/bkn_tri_setup_cross.sv
rtl/bkn_tri_setup_delay.sv
rtl/bkn_tri_setup_plane.sv
rtl/bkn_zs.sv
rtl/bkn_zs_lane.sv
rtl/bkn_zs_late.sv
rtl/bkn_zs_word.sv
rtl/bkn_zs_write.sv
rtl/bkn_hiz_lane.sv
rtl/bkn_hiz.sv
rtl/bkn_top.sv
