// Velletri-MUD layout build: the array at 16 PEs, other units whole
+define+VMD_TOP_PE_COUNT=16
-f rtl/vmd_top.f
