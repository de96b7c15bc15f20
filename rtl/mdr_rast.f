mdr_pkg.sv
mdr_fp_pkg.sv
mdr_ahead_queue.sv
mdr_beat_buf.sv
mdr_bin_alloc.sv
mdr_bin_cache.sv
mdr_bin_tiles.sv
mdr_bin_writer.sv
mdr_binner.sv
mdr_cmd_fence.sv
mdr_cmd_proc.sv
mdr_cmd_regs.sv
mdr_cmd_ring.sv
mdr_cmd_seq.sv
mdr_cmd_sig.sv
mdr_color.sv
mdr_color_blend.sv
mdr_color_dispatch.sv
mdr_color_seq.sv
mdr_color_write.sv
mdr_depth.sv
mdr_depth_plane.sv
mdr_depth_test.sv
mdr_draw_table.sv
mdr_fifo.sv
mdr_index_fetch.sv
mdr_interp.sv
mdr_interp_fixed.sv
mdr_interp_persp.sv
mdr_interp_persp_plane.sv
mdr_line_back.sv
mdr_line_front.sv
mdr_line_rsqrt.sv
mdr_line_setup.sv
mdr_line_store.sv
mdr_mem_arb.sv
mdr_mem_arb_rd.sv
mdr_mem_arb_track.sv
mdr_mem_arb_wr.sv
mdr_plane_bank.sv
mdr_prim_asm.sv
mdr_ram_sp.sv
mdr_rast.sv
mdr_raster.sv
mdr_raster_coarse.sv
mdr_raster_emit.sv
mdr_raster_fine.sv
mdr_raster_front.sv
mdr_raster_hiz.sv
mdr_raster_smooth.sv
mdr_raster_stipple.sv
mdr_raster_zplane.sv
mdr_recip.sv
mdr_reset_sync.sv
mdr_ring_ptr.sv
mdr_sched_buf.sv
mdr_sched_emit.sv
mdr_sched_list.sv
mdr_sched_rec.sv
mdr_sched_walk.sv
mdr_setup_route.sv
mdr_sig.sv
mdr_skid.sv
mdr_tile_buf.sv
mdr_tile_load.sv
mdr_tile_plane.sv
mdr_tile_sched.sv
mdr_tile_state.sv
mdr_tile_store.sv
mdr_tri_edges.sv
mdr_tri_persp.sv
mdr_tri_planes.sv
mdr_tri_record.sv
mdr_tri_row.sv
mdr_tri_setup.sv
mdr_vertex_decode.sv
mdr_vertex_fetch.sv
mdr_wr_history.sv
