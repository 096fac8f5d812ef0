-f dv/sal_tb.f
dv/coverage/sal_cover_points.sv
dv/coverage/sal_cover_admission.sv
dv/coverage/sal_cover_victims.sv
dv/coverage/sal_cover_errors.sv
dv/coverage/sal_cover_bind.sv
