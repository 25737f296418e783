from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np

NUM_COLS = 40
NO_BLOCK = -1
RATES = {"34": 10, "45": 8, "78": 5, "910": 4}  # rate name to row count
FAMILIES = ("a", "b", "w3", "sparse")
CODE_DIR = Path(__file__).resolve().parents[2] / "tests" / "cases" / "codes"


@dataclass(frozen=True, eq=False)
class Code:
    """One lifted code.

    ``shifts[r, c]`` is the circulant shift of block (r, c), or -1 where the
    block is absent (0x7F in the code table). Check i of row r connects to bit
    (i + h) mod z of column c.
    """

    z: int
    rows: int
    shifts: np.ndarray
    order: list
    offset: int
    name: str = ""
    _cache: dict = field(default_factory=dict, repr=False, compare=False)

    @property
    def k(self):
        """Information bits, (40 - rows) * z."""
        return (NUM_COLS - self.rows) * self.z

    @property
    def n(self):
        """Code bits, 40 * z."""
        return NUM_COLS * self.z

    @property
    def info_cols(self):
        return NUM_COLS - self.rows

    def blocks(self, row):
        """Columns and shifts of the blocks of a row, in column order."""
        cols = np.flatnonzero(self.shifts[row] >= 0)
        return cols, self.shifts[row, cols]

    def row_weight(self, row):
        return int(np.count_nonzero(self.shifts[row] >= 0))

    def with_offset(self, offset):
        """Same code with another min-sum offset."""
        return replace(self, offset=offset, _cache={})

    def expand_h(self):
        """Parity-check matrix over GF(2), uint8 of shape (rows * z, 40 * z)."""
        if "h" not in self._cache:
            z = self.z
            h = np.zeros((self.rows * z, self.n), dtype=np.uint8)
            checks = np.arange(z)
            for r in range(self.rows):
                cols, shifts = self.blocks(r)
                for c, s in zip(cols, shifts):
                    h[r * z + checks, c * z + (checks + s) % z] = 1
            self._cache["h"] = h
        return self._cache["h"]

    def validate(self):
        """Raise ValueError if the code breaks a table rule."""
        m, z = self.rows, self.z
        if not 4 <= m <= 10 or self.shifts.shape != (m, NUM_COLS):
            raise ValueError("bad shape")
        if np.any((self.shifts < NO_BLOCK) | (self.shifts >= z)):
            raise ValueError("shift out of range")
        if sorted(self.order) != list(range(m)):
            raise ValueError("layer order is not a permutation")
        if not 0 <= self.offset <= 3:
            raise ValueError("offset out of range")
        present = self.shifts >= 0
        if np.any(present.sum(axis=1) > 32):
            raise ValueError("row with more than 32 blocks")
        for j in range(m):
            allowed = {j, j + 1} if j < m - 1 else {m - 1}
            rows = set(np.flatnonzero(present[:, NUM_COLS - m + j]).tolist())
            if not rows <= allowed:
                raise ValueError(f"parity column {j} off the staircase")


def load(path):
    """Read a code file written by gen_codes.py."""
    path = Path(path)
    lines = [ln.split() for ln in path.read_text().splitlines()
             if ln.strip() and not ln.startswith("#")]
    head = lines[0]
    if head[0] != "z" or head[2] != "rows" or head[4] != "offset":
        raise ValueError(f"{path}: bad header")
    z, rows, offset = int(head[1]), int(head[3]), int(head[5])
    if lines[1][0] != "order":
        raise ValueError(f"{path}: no layer order")
    order = [int(v) for v in lines[1][1:]]
    shifts = np.array([[int(v) for v in ln] for ln in lines[2:2 + rows]],
                      dtype=np.int64)
    code = Code(z=z, rows=rows, shifts=shifts, order=order, offset=offset,
                name=path.stem)
    code.validate()
    return code


def load_code(family, rate, z, directory=None):
    """Load code <family>_<rate>_z<z>.txt, with rate one of 34, 45, 78, 910."""
    directory = Path(directory) if directory else CODE_DIR
    return load(directory / f"{family}_{rate}_z{z}.txt")
