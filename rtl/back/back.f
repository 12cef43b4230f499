gsv_back_pkg.sv
gsv_fs_tables_pkg.sv
gsv_fs_corr.sv
gsv_fs_soft.sv
gsv_fs_front.sv
gsv_fs_pos.sv
gsv_fs_pilot.sv
gsv_fs_repair.sv
gsv_fs_search.sv
gsv_fs_align.sv
gsv_fs_apply.sv
gsv_fs_lines.sv
gsv_fs.sv
gsv_demap_slice.sv
gsv_demap.sv
gsv_out_pack.sv
gsv_out_fifo.sv
gsv_out.sv
gsv_mon_recip.sv
gsv_mon_pilot.sv
gsv_mon_blind.sv
gsv_mon_taps_pkg.sv
gsv_mon_taps_resp.sv
gsv_mon_taps.sv
gsv_mon_est.sv
gsv_mon_snap.sv
gsv_mon.sv
