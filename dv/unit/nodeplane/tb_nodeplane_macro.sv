// =============================================================================
// tb_nodeplane_macro.sv
// Counts the macros instantiated under the store
// =============================================================================

module tb_nodeplane_macro;
  initial begin
    tb_nodeplane_pkg::count_macro($sformatf("%m"));
  end
endmodule

bind fakeregfile_128x64 tb_nodeplane_macro u_count ();
bind fakeregfile_64x64 tb_nodeplane_macro u_count ();
bind fakeregfile_32x46 tb_nodeplane_macro u_count ();
bind fakeram7_256x256 tb_nodeplane_macro u_count ();
bind fakeram7_64x256 tb_nodeplane_macro u_count ();
bind fakeram7_256x32 tb_nodeplane_macro u_count ();
bind fakeram7_128x64 tb_nodeplane_macro u_count ();
bind fakeram7_2048x39 tb_nodeplane_macro u_count ();
