"""Register block test: commands, a register model written from the register map, and the check."""

import argparse
import pathlib
import random
import subprocess
import sys

ID, CTRL, CT_WSEL, COMMIT, COMMIT_STS, ING_ABORT = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14
IRQ_STATUS, IRQ_ENABLE = 0x18, 0x1C
HDR_DROP0, HDR_DROP1, LEN_ERR0, LEN_ERR1 = 0x20, 0x24, 0x28, 0x2C
CORE_PARK, CORE_STS, LBUF_OCC, ROB_OCC = 0x30, 0x34, 0x38, 0x3C
GOV_THR0, GOV_THR1, GOV_LIM0, GOV_LIM1, GOV_STS = 0x40, 0x44, 0x48, 0x4C, 0x50
DISP_WEIGHT, RSV_LBUF, RSV_CORE, RSV_ROB = 0x54, 0x58, 0x5C, 0x60
STAT_SNAP, WIN_CFG, WIN_MEAN0, WIN_MEAN1, VERSION = 0x64, 0x68, 0x6C, 0x70, 0x74
HARQ_FLUSH, HARQ_VALID = 0x80, 0x84
STAT = 0x1000
BUILD_IDS = {"trx": 0, "rx2": 1, "fh": 2}
Z, SLOTS, ROB_DEPTH = 16, 4, 72
VERSION_VALUE = 1 << 8  # MAJOR 1, MINOR 0
STAT_WAITS = 2  # the stand-in answers as the statistics unit does

# Inputs of the testbench's register block
LBUF_VALUE = 1 | 2 << 8 | 3 << 16
ROB_VALUE = 5 | 9 << 16
GOV_STS_VALUE = 5 | 7 << 8
WIN_MEAN_VALUES = {WIN_MEAN0: 0x123 | 0x1111 << 16, WIN_MEAN1: 0x456 | 0x2222 << 16}
HARQ_VALID_VALUE = 0xC35A
MISS_CAUSE = 2  # causes 0 and 1 are WIN0 and WIN1


def stat_value(addr):
    offset = addr - STAT
    return 0x5A000000 | (offset >> 10) << 16 | (offset >> 6 & 0xF) << 8 | (offset >> 2 & 0xF)


def fields(shifts, width, low, high):
    return [(shift, width, low, high) for shift in shifts]


class Model:
    """Registers with their reset values, field ranges and access, from the register map."""

    def __init__(self, build, cores):
        self.build = build
        self.fh = build == "fh"
        self.cores = cores
        self.ranged = {
            GOV_THR0: fields([0, 8, 16, 24], 5, 0, 16),
            GOV_THR1: fields([0, 8, 16, 24], 5, 0, 16),
            GOV_LIM0: fields([0, 4, 8, 12], 4, 0, 8) + fields([16], 4, 0, 15),
            GOV_LIM1: fields([0, 4, 8, 12], 4, 0, 8) + fields([16], 4, 0, 15),
            DISP_WEIGHT: fields([0, 8], 4, 1, 15),
            RSV_LBUF: fields([0, 8], 5, 0, 8),
            RSV_CORE: fields([0, 8], 6, 0, cores * SLOTS // 2),
            RSV_ROB: fields([0, 8], 7, 0, ROB_DEPTH // 2),
            WIN_CFG: fields([0, 8], 4, 0, 12),
        }
        irq_mask = 0x1FF if self.fh else 0xFF
        self.masks = {CTRL: 1, ING_ABORT: 3, IRQ_STATUS: irq_mask, IRQ_ENABLE: irq_mask,
                      CORE_PARK: (1 << cores) - 1, STAT_SNAP: 1, HARQ_FLUSH: 0xFFFF}
        for addr, field_list in self.ranged.items():
            self.masks[addr] = sum(((1 << w) - 1) << s for s, w, _, _ in field_list)
        self.read_only = {ID, HDR_DROP0, HDR_DROP1, LEN_ERR0, LEN_ERR1, CORE_STS, LBUF_OCC,
                          ROB_OCC, GOV_STS, WIN_MEAN0, WIN_MEAN1, VERSION}
        if self.fh:
            self.read_only.add(HARQ_VALID)
        self.code_table = {CT_WSEL, COMMIT, COMMIT_STS}
        self.snapshots = 0
        self.restarts = 0
        self.flushes = 0
        self.reset()

    def reset(self):
        self.values = {CTRL: 0, ING_ABORT: 0, IRQ_STATUS: 0, IRQ_ENABLE: 0, CORE_PARK: 0,
                       STAT_SNAP: 0, GOV_THR0: 0x0F0D0B09, GOV_THR1: 0x0F0D0B09,
                       GOV_LIM0: 0x00022346, GOV_LIM1: 0x00022346, DISP_WEIGHT: 0x0101,
                       RSV_LBUF: 0x0404, RSV_CORE: 0x0808, RSV_ROB: 0x1010, WIN_CFG: 0x0606}
        if self.fh:
            self.values[HARQ_FLUSH] = 0
        self.abort = 0
        self.restart = 0
        self.flush = 0

    def kind(self, addr):
        if addr & 3:
            return None
        if addr in self.values or addr in self.read_only:
            return "local"
        if addr in self.code_table:
            return "table"
        if STAT <= addr < STAT + 0x800:
            counter, stream = addr >> 2 & 0xF, addr >> 10 & 1
            if counter < 13 or (self.fh and stream == 0):
                return "stat"
        return None

    def id_value(self):
        return 0xB7 | BUILD_IDS[self.build] << 8 | Z << 12 | self.cores << 20 | SLOTS << 28

    def read(self, addr):
        """(data, err, wait states allowed)"""
        kind = self.kind(addr)
        if kind is None:
            return 0, 1, False
        if kind == "table":
            return 0xC7C70000 | addr, 0, True
        if kind == "stat":
            return stat_value(addr), 0, True
        fixed = {ID: self.id_value(), LBUF_OCC: LBUF_VALUE, ROB_OCC: ROB_VALUE,
                 GOV_STS: GOV_STS_VALUE, CORE_STS: self.values[CORE_PARK],
                 VERSION: VERSION_VALUE, ING_ABORT: 0, STAT_SNAP: 0, **WIN_MEAN_VALUES}
        if self.fh:
            fixed.update({HARQ_FLUSH: 0, HARQ_VALID: HARQ_VALID_VALUE})
        if addr in fixed:
            return fixed[addr], 0, False
        return self.values.get(addr, 0), 0, False

    def write_error(self, addr, data):
        kind = self.kind(addr)
        if kind is None or kind == "stat" or addr in self.read_only:
            return 1
        if kind == "table":
            return 0
        if data & ~self.masks[addr]:
            return 1
        for shift, width, low, high in self.ranged.get(addr, []):
            if not low <= (data >> shift & ((1 << width) - 1)) <= high:
                return 1
        return 0

    def raise_cause(self, cause):
        if cause < MISS_CAUSE:
            self.values[IRQ_STATUS] |= 1 << (6 + cause)
        elif self.fh:
            self.values[IRQ_STATUS] |= 1 << 8

    def write(self, addr, data, cause=None):
        """(err, wait states allowed, snapshot pulse)"""
        err = self.write_error(addr, data)
        self.abort = 0
        self.restart = 0
        self.flush = 0
        kind = self.kind(addr)
        snap = 0
        if not err and kind == "local":
            if addr == IRQ_STATUS:
                self.values[IRQ_STATUS] &= ~data
            elif addr == ING_ABORT:
                self.abort = data
            elif addr == STAT_SNAP:
                snap = data & 1
            elif addr == HARQ_FLUSH:
                self.flush = data
            else:
                self.values[addr] = data
            if addr == WIN_CFG:
                self.restart = 1
        if cause is not None:
            self.raise_cause(cause)
        return err, kind in ("table", "stat"), snap

    def outputs(self):
        def gov(s):
            thr, lim = self.values[GOV_THR0 + 4 * s], self.values[GOV_LIM0 + 4 * s]
            value = (lim >> 16 & 0xF) << 36
            for i in range(4):
                value |= (thr >> 8 * i & 0x1F) << (16 + 5 * i) | (lim >> 4 * i & 0xF) << 4 * i
            return value

        def pair(addr, width):
            value = self.values[addr]
            return (value >> 8 & ((1 << width) - 1)) << width | (value & ((1 << width) - 1))

        disp = pair(DISP_WEIGHT, 4) << 36 | pair(RSV_LBUF, 5) << 26 | pair(RSV_CORE, 6) << 14 \
            | pair(RSV_ROB, 7)
        irq = int(self.values[IRQ_STATUS] & self.values[IRQ_ENABLE] != 0)
        return [gov(0), gov(1), disp, pair(WIN_CFG, 4), self.values[CORE_PARK],
                self.values[CTRL], irq, self.restart, self.abort]


def random_field_value(rng, model, addr, valid):
    if addr not in model.ranged:
        return rng.randrange(1 << 32) & (model.masks[addr] if valid else 0xFFFFFFFF)
    value = 0
    for shift, width, low, high in model.ranged[addr]:
        value |= rng.randint(low, high) << shift
    if not valid:
        shift, width, low, high = rng.choice(model.ranged[addr])
        value &= ~(((1 << width) - 1) << shift)
        if high + 1 < 1 << width and rng.random() < 0.7:
            value |= rng.randint(high + 1, (1 << width) - 1) << shift
        elif low > 0:
            pass
        else:
            value |= 1 << 31 if model.masks[addr] >> 31 == 0 else 0
    return value


def commands(seed, model):
    rng = random.Random(seed)
    cmds = []
    locals_ = sorted(set(model.values) | model.read_only)
    for addr in locals_ + [CT_WSEL, COMMIT_STS, STAT, STAT + 0x7F0, STAT + 0x430]:
        cmds.append(("R", addr, 0, -1))
    cmds.append(("RSTR", STAT + 0x448, 0, -1))
    cmds.append(("W", ING_ABORT, 5, -1))
    for data in (0, VERSION_VALUE):
        cmds.append(("W", VERSION, data, -1))
    cmds.append(("R", VERSION, 0, -1))
    cmds.append(("RSTR", VERSION, 0, -1))
    for _ in range(300):
        roll = rng.random()
        if roll < 0.55:
            addr = rng.choice(sorted(model.ranged) + [CTRL, IRQ_ENABLE, CORE_PARK])
            cmds.append(("W", addr, random_field_value(rng, model, addr, rng.random() < 0.6), -1))
            cmds.append(("R", addr, 0, -1))
        elif roll < 0.65:
            s, e, k = rng.randint(0, 1), rng.randint(0, 15), rng.randint(0, 15)
            addr = STAT + 1024 * s + 64 * e + 4 * k
            cmds.append(("W" if rng.random() < 0.2 else "R", addr, 0, -1))
        elif roll < 0.72:
            addr = rng.choice([0x007C, 0x0078, 0x00FC, 0x0100, 0x0800, 0x1800, 0x2000, 0x0066,
                               ID, GOV_STS, WIN_MEAN0, WIN_MEAN1, LBUF_OCC, VERSION])
            cmds.append(("W", addr, rng.randrange(1 << 32), -1))
            cmds.append(("R", addr, 0, -1))
        elif roll < 0.80:
            cmds.append(("W", STAT_SNAP, rng.choice([0, 1, 1, 2]), -1))
            cmds.append(("W", ING_ABORT, rng.choice([0, 1, 2, 3, 4]), -1))
        elif roll < 0.88:
            cmds.append(("WIN", 0, 0, rng.randint(0, 1)))
            cmds.append(("R", IRQ_STATUS, 0, -1))
        elif roll < 0.95:
            # A W1C write meeting a new cause of the same or the other bit
            cmds.append(("W", IRQ_STATUS, rng.choice([0x40, 0x80, 0xC0, 0xFF]),
                         rng.randint(0, 1)))
            cmds.append(("R", IRQ_STATUS, 0, -1))
        else:
            op = rng.choice(["RSTR", "RSTW"])
            if op == "RSTR":
                addr = rng.choice(locals_ + [STAT + 4, CT_WSEL])
                cmds.append((op, addr, 0, -1))
            else:
                addr = rng.choice([CTRL, STAT_SNAP, WIN_CFG, GOV_THR1, CORE_PARK, RSV_ROB])
                cmds.append((op, addr, random_field_value(rng, model, addr, True), -1))
                cmds.append(("R", addr, 0, -1))
        if model.fh and rng.random() < 0.2:
            cmds += harq_step(rng)
    return cmds


def harq_step(rng):
    """Flushes, HARQ_VALID, the miss cause and the HARQ counters of btn_fh."""
    roll = rng.random()
    if roll < 0.35:
        data = rng.randrange(1 << 16)
        if rng.random() < 0.2:
            data |= 1 << rng.randint(16, 31)
        return [("W", HARQ_FLUSH, data, -1), ("R", HARQ_FLUSH, 0, -1)]
    if roll < 0.5:
        return [("W", HARQ_VALID, rng.randrange(1 << 32), -1), ("R", HARQ_VALID, 0, -1)]
    if roll < 0.65:
        return [("WIN", 0, 0, MISS_CAUSE), ("R", IRQ_STATUS, 0, -1)]
    if roll < 0.8:
        # A W1C write meeting a new miss or WIN cause
        return [("W", IRQ_STATUS, rng.choice([0x100, 0x1C0, 0x1FF, 0x40]),
                 rng.choice([0, 1, MISS_CAUSE])), ("R", IRQ_STATUS, 0, -1)]
    s, e, k = rng.randint(0, 1), rng.randint(0, 15), rng.randint(13, 15)
    return [("R", STAT + 1024 * s + 64 * e + 4 * k, 0, -1)]


def harq_commands():
    """The HARQ addresses and IRQ bit 8, with the same list for every build."""
    cmds = [("R", ID, 0, -1)]
    for addr in (HARQ_FLUSH, HARQ_VALID):
        cmds += [("R", addr, 0, -1), ("W", addr, 0, -1), ("W", addr, 0x8001, -1),
                 ("W", addr, 0x10000, -1), ("R", addr, 0, -1)]
    cmds += [("W", IRQ_ENABLE, 0x100, -1), ("R", IRQ_ENABLE, 0, -1),
             ("W", IRQ_ENABLE, 0x1C0, -1), ("R", IRQ_ENABLE, 0, -1),
             ("WIN", 0, 0, MISS_CAUSE), ("R", IRQ_STATUS, 0, -1),
             ("W", IRQ_STATUS, 0x100, -1), ("R", IRQ_STATUS, 0, -1),
             ("W", IRQ_STATUS, 0x100, MISS_CAUSE), ("R", IRQ_STATUS, 0, -1),
             ("W", IRQ_STATUS, 0x1FF, -1), ("R", IRQ_STATUS, 0, -1),
             ("RSTR", HARQ_VALID, 0, -1), ("RSTW", HARQ_FLUSH, 0x00FF, -1)]
    for s in (0, 1):
        for k in (12, 13, 14, 15):
            cmds.append(("R", STAT + 1024 * s + 64 * 9 + 4 * k, 0, -1))
    cmds.append(("W", STAT + 4 * 14, 0, -1))
    return cmds


def check(cmds, log_path, model):
    lines = [line.split() for line in log_path.read_text().split("\n") if line.strip()]
    failures = []
    counts = {"transfers": 0, "errors": 0, "setup_in_reset": 0}
    index = 0
    for op, addr, data, extra in cmds:
        if op == "WIN":
            model.raise_cause(extra)
            continue
        if op in ("RSTR", "RSTW"):
            model.reset()
            counts["setup_in_reset"] += 1
        write = op in ("W", "RSTW")
        if index + 1 >= len(lines):
            failures.append("the log ends early")
            break
        seen, out = lines[index], lines[index + 1]
        index += 2
        snapshots_before, restarts_before = model.snapshots, model.restarts
        if write:
            err, may_wait, snap = model.write(addr, data, extra if extra >= 0 else None)
            expected_data = data
            next_abort = data & 3 if addr == ING_ABORT and not err else 0
        else:
            expected_data, err, may_wait = model.read(addr)
            snap, next_abort = 0, 0
            model.abort = model.restart = model.flush = 0
        if err:
            expected_data = data if write else 0
        model.snapshots += snap
        model.restarts += model.restart
        counts["transfers"] += 1
        counts["errors"] += err
        got_data, got_err, waits, got_snap, got_next, got_snaps, got_restarts = (
            int(seen[2], 16), int(seen[3], 16), int(seen[4]), int(seen[5]), int(seen[6]),
            int(seen[7]), int(seen[8]))
        where = f"{op} {addr:04x} {data:08x}"
        if got_err != err:
            failures.append(f"{where}: PSLVERR {got_err}, expected {err}")
        if got_data != expected_data:
            failures.append(f"{where}: data {got_data:08x}, expected {expected_data:08x}")
        if waits and not may_wait:
            failures.append(f"{where}: {waits} wait states, expected none")
        if not write and not err and STAT <= addr < STAT + 0x800 and waits != STAT_WAITS:
            failures.append(f"{where}: {waits} wait states, expected {STAT_WAITS}")
        if got_snap != snap or got_next != next_abort:
            failures.append(f"{where}: snapshot {got_snap} abort_next {got_next}, expected "
                            f"{snap} {next_abort}")
        if (got_snaps, got_restarts) != (snapshots_before, restarts_before):
            failures.append(f"{where}: {got_snaps} snapshots and {got_restarts} restarts "
                            f"before it, expected {snapshots_before} and {restarts_before}")
        if model.fh:
            got_flush, got_flushes = int(seen[9], 16), int(seen[10])
            if (got_flush, got_flushes) != (model.flush, model.flushes):
                failures.append(f"{where}: flush {got_flush:04x} after {got_flushes} flushes, "
                                f"expected {model.flush:04x} after {model.flushes}")
            model.flushes += model.flush != 0
        got_out = [int(x, 16) for x in out[1:8]] + [int(out[8]), int(out[9])]
        if got_out != model.outputs():
            failures.append(f"{where}: outputs {[hex(x) for x in got_out]}, expected "
                            f"{[hex(x) for x in model.outputs()]}")
    end = lines[-1] if lines else []
    if not end or end[0] != "E" or (int(end[1]), int(end[2])) != (model.snapshots,
                                                                    model.restarts):
        failures.append(f"end line {end}, expected {model.snapshots} snapshots and "
                        f"{model.restarts} restarts")
    elif model.fh and int(end[3]) != model.flushes:
        failures.append(f"end line {end}, expected {model.flushes} flushes")
    return failures, counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", required=True, type=pathlib.Path)
    parser.add_argument("--sim", action="append", required=True,
                        help="build=binary, for example rx2=path/to/btn_csr_tb")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2])
    args = parser.parse_args()
    passed = failed = 0
    for sim in args.sim:
        build, binary = sim.split("=", 1)
        runs = [(f"csr_{build}_seed{seed}", seed, commands(seed, Model(build, 8)))
                for seed in args.seeds]
        runs.append((f"csr_{build}_harq", 1, harq_commands()))
        for name, seed, cmds in runs:
            folder = args.build_dir / name
            folder.mkdir(parents=True, exist_ok=True)
            cmd_path, log_path = folder / "cmd.txt", folder / "sim.log"
            cmd_path.write_text("".join(f"{op} {addr:x} {data:x} {extra}\n"
                                        for op, addr, data, extra in cmds))
            log_path.unlink(missing_ok=True)
            run = subprocess.run([binary, f"+cmd={cmd_path}", f"+log={log_path}",
                                  "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                                 capture_output=True, text=True)
            (folder / "run.out").write_text(run.stdout + run.stderr)
            if run.returncode != 0 or not log_path.exists():
                failures, counts = [f"simulator exit {run.returncode}, see {folder}/run.out"], {}
            else:
                failures, counts = check(cmds, log_path, Model(build, 8))
            if failures:
                failed += 1
                print(f"FAIL {name}")
                for failure in failures[:10]:
                    print(f"  {failure}")
            else:
                passed += 1
                print(f"PASS {name} " + " ".join(f"{k}={v}" for k, v in counts.items()))
    print(f"csr: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
