reg/tkd_reg_axil.v
reg/tkd_reg_counter.v
reg/tkd_reg_lane.v
reg/tkd_reg_tree.v
reg/tkd_reg_global.v
reg/tkd_reg.v
