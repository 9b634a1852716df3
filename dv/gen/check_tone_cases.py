# Check that the committed tone scenes are what the scene generator writes

import filecmp
import pathlib
import subprocess
import sys
import tempfile

here = pathlib.Path(__file__).resolve().parent
cases = here.parent / "tests" / "cases"

with tempfile.TemporaryDirectory() as folder:
    print(f"regenerate the tone scenes into {folder}")
    subprocess.run([sys.executable, str(here / "klt_tone_scenes.py"), folder], check=True, stdout=subprocess.DEVNULL)
    made = sorted(path.name for path in pathlib.Path(folder).glob("tone_*.npz"))
    kept = sorted(path.name for path in cases.glob("tone_*.npz"))
    if not made or made != kept:
        sys.exit(f"FAIL: generated {made}, committed {kept}")
    for name in made:
        if not filecmp.cmp(pathlib.Path(folder) / name, cases / name, shallow=False):
            sys.exit(f"FAIL: {name} differs from the committed case")
        print(f"  {name}: same")
print(f"PASS: {len(made)} committed tone scenes match the generator")
