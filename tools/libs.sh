# Libraries, cell rules and source lists shared by the synthesis, size,
# layout and equivalence scripts; sourced after the caller defines fail()

[[ -n "${FLOW_HOME:-}" ]] || fail "FLOW_HOME is not set, so the ASAP7 libraries cannot be found"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
seq_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Slow-corner RVT cells first, since the first library sets the units,
# and the RAM macros that the RAM wrapper can choose last
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$seq_lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
ram_macros=(fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 fakeram7_256x32
  fakeram7_256x34 fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39)
for macro in "${ram_macros[@]}"; do
  libs+=("$lib_dir/$macro.lib")
done
for lib in "${libs[@]}"; do
  [[ -f "$lib" ]] || fail "missing library $lib"
done

# Cells the platform keeps out of synthesis
dont_use=('*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*')

# The reserve and shadow sets of the register block are arrays of 212 flop
# words (8,268 bits each) by design, because the shadow set is decoded every
# cycle, so the limit on arrays built from registers is raised above the
# default 4,096
memory_limit=8192

# Expand the nested design lists into plain file names
expand_list() {
  local word rest
  while read -r word rest; do
    [[ -z "$word" || "$word" == //* || "$word" == \#* ]] && continue
    if [[ "$word" == -f ]]; then
      expand_list "$rest"
    else
      echo "$word"
    fi
  done <"$1"
}
