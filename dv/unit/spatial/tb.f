+define+VTNR_MAX_WIDTH=512
+define+VTNR_MAX_HEIGHT=512
-f rtl/vtnr.f
+incdir+dv/model
dv/model/vtnr_model_pkg.sv
dv/unit/spatial/tb_spatial.sv
