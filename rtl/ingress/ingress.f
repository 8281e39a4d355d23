rtl/ingress/mh_ingress_pkg.sv
rtl/ingress/mh_ingress_nco_pkg.sv
rtl/ingress/mh_ingress_lane.sv
rtl/ingress/mh_ingress_stream.sv
rtl/ingress/mh_ingress_derot.sv
rtl/ingress/mh_ingress.sv
