+incdir+dv/model
+incdir+dv/unit/place
rtl/ero_pkg.sv
rtl/ero_place_pkg.sv
rtl/ero_ram_hold.sv
rtl/ero_ram_sp.sv
rtl/ero_ram_1r1w.sv
rtl/ero_fifo.sv
rtl/ero_fifo_ram.sv
rtl/ero_rr_pick.sv
rtl/ero_place_ctx.sv
rtl/ero_place_pick.sv
rtl/ero_place_issue.sv
rtl/ero_place_advance.sv
rtl/ero_place_plan.sv
rtl/ero_place_wr.sv
rtl/ero_place_ids.sv
rtl/ero_place_ext.sv
rtl/ero_place_unpack.sv
rtl/ero_place_hold.sv
rtl/ero_place_cap.sv
rtl/ero_place_fence.sv
rtl/ero_place.sv
dv/model/ero_model_pkg.sv
dv/unit/place/tb_ero_place_pkg.sv
dv/unit/place/tb_ero_place.sv
