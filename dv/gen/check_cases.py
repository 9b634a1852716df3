# Check that the committed image set is what the generator writes

import filecmp
import pathlib
import subprocess
import sys
import tempfile

here = pathlib.Path(__file__).resolve().parent
cases = here.parent / "tests" / "cases"

with tempfile.TemporaryDirectory() as folder:
    print(f"regenerate the image set into {folder}")
    subprocess.run([sys.executable, str(here / "klt_images.py"), folder,
                    "--width", "64", "--height", "32"], check=True, stdout=subprocess.DEVNULL)
    made = sorted(p.name for p in pathlib.Path(folder).glob("*.npz"))
    kept = sorted(p.name for p in cases.glob("*.npz") if not p.name.startswith(("hdr_", "tone_")))
    if not made or made != kept:
        sys.exit(f"FAIL: generated {made}, committed {kept}")
    for name in made:
        if not filecmp.cmp(pathlib.Path(folder) / name, cases / name, shallow=False):
            sys.exit(f"FAIL: {name} differs from the committed case")
        print(f"  {name}: same")
print(f"PASS: {len(made)} committed cases match the generator")
