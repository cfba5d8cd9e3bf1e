"""Reader of the step and output logs the code-generator harness writes (cg_steps.txt,
cg_out.txt), parsed incrementally into one record per step."""

from __future__ import annotations

from env.lane.lane_codegen_channel import CODE_NCO


class CodegenLog:
    """steps[i]: cycle, first, null, cut, cut_samples, state (code_nco_t after the step, or
    None until logged), out (mask, replica bits, fingers[f][k], history, or None)."""

    def __init__(self, lane_samples: int, num_fingers: int):
        self.L = lane_samples
        self.NF = num_fingers
        self.steps = []
        self._files = {"cg_steps.txt": 0, "cg_out.txt": 0}
        self._next_state = 0
        self._next_out = 0

    def _read(self, name):
        try:
            with open(name) as f:
                f.seek(self._files[name])
                data = f.read()
        except FileNotFoundError:
            return []
        # Keep a partial last line for the next read.
        cut = data.rfind("\n") + 1
        self._files[name] += cut
        return data[:cut].splitlines()

    def update(self):
        for line in self._read("cg_steps.txt"):
            fields = line.split()
            if fields[0] == "S":
                self.steps.append({"cycle": int(fields[1]), "first": int(fields[2]),
                                   "null": int(fields[3]), "cut": int(fields[4]),
                                   "cut_samples": int(fields[5]), "state": None, "out": None})
            elif fields[0] == "T":
                self.steps[self._next_state]["state"] = CODE_NCO.unpack(int(fields[2], 16))
                self._next_state += 1
        for line in self._read("cg_out.txt"):
            fields = line.split()
            mask, replica, fingers, history = (int(x, 16) for x in fields[2:6])
            L, NF = self.L, self.NF
            fv = []
            for f in range(NF):
                row = []
                for k in range(L):
                    v = (fingers >> (5 * (f * L + k))) & 0x1F
                    row.append(v - 32 if v & 0x10 else v)
                fv.append(row)
            self.steps[self._next_out]["out"] = {
                "cycle": int(fields[1]), "mask": mask,
                "replica": [(replica >> k) & 1 for k in range(L)], "fingers": fv,
                "history": history}
            self._next_out += 1

    def runs(self):
        """Steps split into runs (a run starts at a step with first set)."""
        out = []
        for step in self.steps:
            if step["first"] or not out:
                out.append([])
            out[-1].append(step)
        return out
