rtl/dmt_pkg.sv
-f dv/models.f
-f dv/tb.f
dv/gate/dmt_gate_known.sv
dv/gate/dmt_gate_bind.sv
