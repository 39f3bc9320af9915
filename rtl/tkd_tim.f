-F common.f
tim/tkd_tim_rrc_rom.v
tim/tkd_tim_rot.v
tim/tkd_tim_nco.v
tim/tkd_tim_horner.v
tim/tkd_tim_farrow.v
tim/tkd_tim_rrc.v
tim/tkd_tim_level.v
tim/tkd_tim_gardner.v
tim/tkd_tim.v
