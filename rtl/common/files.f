cm_rst_sync.v
cm_rst_stage.v
cm_fifo.v
cm_skid.v
cm_ram_1p.v
cm_ram_2p.v
cm_recip.v
cm_rsqrt.v
-F ${CM_ROOT}/rtl/common/macros/files.f
