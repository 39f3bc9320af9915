-F common.f
car/tkd_car_point_rom.v
car/tkd_car_noise_rom.v
car/tkd_car_update.v
car/tkd_car_taps.v
car/tkd_car_phase.v
car/tkd_car_fir.v
car/tkd_car_rotate.v
car/tkd_car_cma.v
car/tkd_car_points.v
car/tkd_car_slicer.v
car/tkd_car_error.v
car/tkd_car_noise.v
car/tkd_car_cordic.v
car/tkd_car_apsk_acc.v
car/tkd_car_apsk_check.v
car/tkd_car_apsk_est.v
car/tkd_car_apsk.v
car/tkd_car_lag_est.v
car/tkd_car_lag_phase.v
car/tkd_car_lag.v
car/tkd_car.v
