# Libraries, cell rules, source lists and the top level's instances shared by
# the synthesis, size, layout and equivalence scripts; sourced after the
# caller defines fail()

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

# List the instances of a top level as "instance module unit". A unit is a
# module with a folder of its own beside the top (rtl/tone/klt_tone.sv), and
# its name is that folder; other instances get "-".
top_instances() {
  python3 - "$1" <<'PYTHON'
import re
import sys
from pathlib import Path

top = Path(sys.argv[1])
text = top.read_text()
text = re.sub(r"/\*.*?\*/", "", re.sub(r"//[^\n]*", "", text), flags=re.S)
parameters = r"(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?"
for module, instance in re.findall(r"\b(klt_\w+)\s*" + parameters + r"\b(\w+)\s*\(", text):
    name = module[len("klt_"):]
    unit = name if (top.parent / name / f"{module}.sv").is_file() else "-"
    print(instance, module, unit)
PYTHON
}
