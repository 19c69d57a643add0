-GMESH_COLS=2
-GMESH_ROWS=2
-f rtl/jv_array_4x4.f
