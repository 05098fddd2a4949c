cm_tpd_plan_rom.v
cm_tpd_twiddle_rom.v
cm_tpd_twiddle.v
cm_tpd_lane.v
cm_tpd_scal.v
cm_tpd_legs.v
cm_tpd_pass.v
cm_tpd_rdout.v
cm_tpd_seq.v
cm_tpd_addr.v
cm_tpd_in.v
cm_tpd_out.v
cm_tpd.v
