dv/model/sc_mbist_model_pkg.sv
dv/common/sc_top_if.sv
dv/common/tb_flip_pkg.sv
dv/mbist/tb_mbist_mem.sv
dv/mbist/tb_mbist_collars.sv
dv/mbist/tb_mbist_fuse_box.sv
dv/campaign_mbist/tb_mbist_campaign_pkg.sv
dv/campaign_mbist/tb_mbist_campaign_mem.sv
dv/campaign_mbist/tb_mbist_campaign_flip.sv
dv/campaign_mbist/tb_mbist_campaign.sv
dv/common/tb_quiesce_ack.sv
dv/common/tb_fault_check.sv
