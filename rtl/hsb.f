+incdir+rtl
rtl/hsb_ram_sp.v
rtl/hsb_cfg.v
rtl/hsb_sq.v
rtl/hsb_sb.v
rtl/hsb_grp_amo.v
rtl/hsb_grp.v
rtl/hsb_fwd.v
rtl/hsb_l1.v
rtl/hsb_mshr.v
rtl/hsb_snp.v
rtl/hsb_top.v
