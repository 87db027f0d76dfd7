+incdir+rtl
rtl/hsb_ram_sp.v
rtl/hsb_cfg.v
rtl/hsb_sq.v
rtl/hsb_sb_line.v
rtl/hsb_sb_read.v
rtl/hsb_sb_forward.v
rtl/hsb_sb_search.v
rtl/hsb_sb.v
rtl/hsb_grp_amo.v
rtl/hsb_grp.v
rtl/hsb_fwd.v
rtl/hsb_l1_tags.v
rtl/hsb_l1_data.v
rtl/hsb_l1_state.v
rtl/hsb_l1_repl.v
rtl/hsb_l1_walk.v
rtl/hsb_l1_guard.v
rtl/hsb_l1_pipe.v
rtl/hsb_l1.v
rtl/hsb_mshr_arb.v
rtl/hsb_mshr_alloc.v
rtl/hsb_mshr_ret.v
rtl/hsb_mshr_wb.v
rtl/hsb_mshr_obq.v
rtl/hsb_mshr_entries.v
rtl/hsb_mshr.v
rtl/hsb_snp.v
rtl/hsb_top.v
