// Sources of the nucleotide build, selected by parameter Build of uv_swa_top
+incdir+common
uv_pkg.sv
common/uv_arbiter.sv
common/uv_clock_gate.sv
common/uv_full_adder.sv
common/uv_half_adder.sv
common/uv_majority.sv
common/uv_ripple_compare.sv
common/uv_ripple_subtract.sv
common/uv_fifo.sv
common/uv_ram_pkg.sv
common/uv_ram_1p.sv
common/uv_ram_1r1w.sv
common/uv_fifo_ram.sv
common/uv_reset_sync.sv
common/uv_request_reg.sv
uv_regs.sv
uv_cmd.sv
uv_dma_rd.sv
uv_dma_wr.sv
uv_dma_outbuf.sv
uv_dma.sv
uv_profile_table.sv
uv_profile.sv
uv_db_stream_walk.sv
uv_db_stream_reader.sv
uv_db_stream_pair.sv
uv_db_stream.sv
uv_array_pe.sv
uv_array_tap.sv
uv_array.sv
uv_boundary_input.sv
uv_boundary_store.sv
uv_boundary_output.sv
uv_boundary_refill.sv
uv_boundary_spill.sv
uv_boundary_collect.sv
uv_boundary.sv
uv_hit_filter.sv
uv_result_writer.sv
uv_tb_pe.sv
uv_traceback_array.sv
uv_traceback_reader.sv
uv_traceback_unpack.sv
uv_traceback_plan.sv
uv_traceback_row_load.sv
uv_traceback_fetch.sv
uv_traceback_boundary_fetch.sv
uv_traceback_spill.sv
uv_traceback_row_buffer.sv
uv_traceback_sweep.sv
uv_traceback_walk.sv
uv_traceback_seek.sv
uv_traceback_list.sv
uv_traceback_entry.sv
uv_traceback_read_mux.sv
uv_traceback.sv
uv_swa_top.sv
