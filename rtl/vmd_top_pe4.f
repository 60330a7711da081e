// Velletri-MUD proof build: 4 PEs and 4-beat bursts
+define+VMD_TOP_PE_COUNT=4
+define+VMD_TOP_BURST_BEATS=4
-f rtl/vmd_top.f
