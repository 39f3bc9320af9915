-F common.f
cap/tkd_cap_lane.v
cap/tkd_cap_ring.v
cap/tkd_cap_ana.v
cap/tkd_cap.v
