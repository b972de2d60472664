-f rtl/ocn.f
-GSGL_EN=0
-GPI_EN=0
-GVIRT_EN=0
