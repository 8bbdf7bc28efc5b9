-f dv/unit/nodeplane/nodeplane_rtl.f
syn/dgv_nodeplane_flat.sv
