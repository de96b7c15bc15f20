import logging
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE.parent / "model"), str(HERE.parent / "tb")]

from mdr_model import Model  # noqa: E402
from ring import TOPO_TRIS, DrawState, PassLayout, Scene, Vtx  # noqa: E402
from scoreboard import compare_memory  # noqa: E402

# usage: gate_case.py prepare|check DIR
#
# prepare writes the memory image and ring registers of the gate-level frame, and check
# compares the memory image that the testbench wrote back with the reference model's.

WORD = 16
RED = (1.0, 0.0, 0.0, 1.0)
GREEN = (0.0, 1.0, 0.0, 1.0)
FENCE = 0x600D


def make_scene():
    # One Gouraud triangle and one flat triangle over all four tiles of a 64x64 target
    scene = Scene()
    scene.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF202020))
    scene.set_state(DrawState())
    scene.draw(TOPO_TRIS, [Vtx(5.3, 4.1, attrs=RED), Vtx(58.7, 12.6, attrs=GREEN), Vtx(20.2, 55.9, attrs=RED),
                           Vtx(40.5, 36.25, attrs=GREEN), Vtx(62.0, 60.5, attrs=GREEN), Vtx(33.0, 63.0, attrs=GREEN)])
    scene.end_pass()
    scene.fence(FENCE)
    return scene


def expected(scene, wptr):
    model = Model(scene.mem)
    model.run(scene.ring_base, scene.ring_size, 0, wptr)
    return model


def prepare(folder):
    scene = make_scene()
    wptr = scene.finish()
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "mem.hex", "w") as out:
        for word in range(len(scene.mem) // WORD):
            value = int.from_bytes(scene.mem[WORD * word:WORD * (word + 1)], "little")
            if value:
                out.write(f"@{word:x}\n{value:032x}\n")
    fence_addr, fence_value = scene.fences[-1]
    (folder / "run.txt").write_text(
        f"{scene.ring_base:x} {scene.ring_size:x} {wptr:x} {fence_addr:x} {fence_value:x}\n")
    return 0


def read_image(path, size):
    image = bytearray(size)
    unknown = []
    word = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("@"):
            word = int(line[1:], 16)
            continue
        if re.fullmatch(r"[0-9a-fA-F]{32}", line):
            image[WORD * word:WORD * (word + 1)] = int(line, 16).to_bytes(WORD, "little")
        elif re.fullmatch(r"[0-9a-fA-FxXzZ]{32}", line):
            unknown.append(word)
        else:
            raise ValueError(f"{path}:{number}: unparsed line {line!r}")
        word += 1
    if word * WORD != size:
        raise ValueError(f"{path}: {word} words, expected {size // WORD}")
    return image, unknown


def check(folder):
    scene = make_scene()
    wptr = scene.finish()
    model = expected(scene, wptr)
    image, unknown = read_image(folder / "final.hex", len(scene.mem))
    log = logging.getLogger("gate")
    logging.basicConfig(level=logging.INFO, format="%(message)s")
    scratch = model.compare_regions()
    unknown = [w for w in unknown if not any(lo <= WORD * w < hi for lo, hi in scratch)]
    targets = [(info["layout"], info.get("tolerance", {})) for info in model.passes]
    errors = compare_memory(image, model.mem, scratch, targets, {}, log)
    for word in unknown[:12]:
        log.error(f"word {WORD * word:#x}: unknown bits")
    print(f"memory image: {len(errors)} mismatching words, {len(unknown)} words with unknown bits")
    return 1 if errors or unknown else 0


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in ("prepare", "check"):
        print("usage: gate_case.py prepare|check DIR")
        return 2
    folder = Path(sys.argv[2])
    return prepare(folder) if sys.argv[1] == "prepare" else check(folder)


if __name__ == "__main__":
    sys.exit(main())
