rtl/pho_pkg.sv
rtl/pho_ram_1p.sv
rtl/pho_capture_buffer.sv
rtl/pho_axi_dma_prefetch.sv
rtl/pho_axi_dma.sv
rtl/pho_capture_top.sv
-f rtl/macros/pho_macros.f
rtl/checkers/pho_capture_checker.sv
rtl/checkers/pho_axi_checker.sv
+incdir+dv/model
+incdir+dv/capture
dv/capture/tb_capture.sv
dv/capture/tb_capture_lanes4.sv
