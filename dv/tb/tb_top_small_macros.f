+define+ERO_ASAP7_MACROS
-GCONNS=4
-GCONTEXTS=16
-GRXBUF_BYTES=2048
dv/macros/asap7_macros.sv
-f dv/tb/tb_top.f
