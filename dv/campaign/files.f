dv/model/sc_model_pkg.sv
dv/model/sc_lbist_model_pkg.sv
dv/common/sc_top_if.sv
dv/common/tb_flip_pkg.sv
dv/campaign/tb_campaign_pkg.sv
dv/campaign/tb_campaign_cut.sv
dv/campaign/tb_campaign_flip.sv
dv/campaign/tb_campaign.sv
dv/common/tb_quiesce_ack.sv
dv/common/tb_fault_check.sv
