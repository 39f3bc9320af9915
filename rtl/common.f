common/tkd_rst_sync.v
common/tkd_fifo.v
common/tkd_ram_sp.v
common/tkd_ram_sp_macro.v
common/tkd_ram_sp_cell.v
common/tkd_ram_1r1w.v
common/tkd_ram_1r1w_macro.v
common/tkd_ram_rf_cell.v
common/tkd_recip.v
common/tkd_recip_seed.v
common/tkd_drr.v
common/tkd_recip_share.v
common/tkd_log2_rom.v
common/tkd_cos_rom.v
common/tkd_point_values.v
