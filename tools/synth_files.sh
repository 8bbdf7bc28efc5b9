# =============================================================================
# synth_files.sh  Sources and libraries shared by synthesis and its checks
# =============================================================================

# Sources of a file list; the macro models stay out, the macros come from Liberty
synth_flatten() {
  local line words
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r -a words <<< "$line"
    [ ${#words[@]} -eq 0 ] && continue
    case ${words[0]} in
      -f|-F) synth_flatten "${words[1]}" ;;
      -*|+*) ;;
      *) echo "${words[0]}" ;;
    esac
  done < "$1"
}

synth_sources() {
  synth_flatten "$1" | grep -v '^rtl/mem/' | sed "s|^|$2/|" | tr '\n' ' '
}

# Slow corner RVT cells, then the macros, since the first library sets the units
synth_libs() {
  local lib_dir=$1/lib/NLDM
  ls $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/fakeregfile_*.lib $lib_dir/fakeram7_{256x256,64x256,256x32,128x64,2048x39}.lib | tr '\n' ' '
}

synth_lefs() {
  ls $1/lef/asap7_tech_1x_201209.lef $1/lef/asap7sc7p5t_28_R_1x_220121a.lef \
    $1/lef/fakeregfile_*.lef $1/lef/fakeram7_{256x256,64x256,256x32,128x64,2048x39}.lef | tr '\n' ' '
}
