dv/common/sw_efuse_model.sv
dv/gate/tb_reset_x.sv
