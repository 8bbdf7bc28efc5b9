-f dv/unit/nodeplane/nodeplane_rtl.f
rtl/dgv_nodeplane_flat.sv
