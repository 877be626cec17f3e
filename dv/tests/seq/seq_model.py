# =============================================================================
# seq_model.py
# Cycle model of the frame timer and phase sequencer
# =============================================================================

IDLE, COMMIT, PROCESS, BOUNDARY = 0, 1, 2, 3
FRAME, LOST, SILENT = 0, 1, 2
SILENT_MAX = 129


def third(a, b):
    return ({0, 1, 2} - {a, b}).pop()


class SeqModel:
    """State is what the outputs show in the current cycle. step() takes
    the inputs of the current cycle and moves to the next one."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.running = False
        self.count = 0
        self.tick = 0
        self.step_name = "idle"
        self.phase = IDLE
        self.pending = False
        self.rin = {"fill": 0, "ready": 2, "proc": 1}
        self.sin = {"fill": 0, "ready": 2, "proc": 1}
        self.proc_rin_busy = False
        self.proc_sin_busy = False
        self.acc = {"kept": None, "silent": 0, "lost": False}
        self.post_silent = 0
        self.cm = {"kept": None, "silent": 0}
        self.rx_req = False
        self.rx_busy = False
        self.frame_lost = False
        self.q_count = 0
        self.q_len = 0
        self.q_end = False
        self.pulses = {}
        self.last_kind = None

    # -------------------------------------------------------------------------
    # Outputs
    # -------------------------------------------------------------------------
    def outputs(self):
        p = self.pulses
        return {
            "frame_tick": self.tick,
            "seq_tick": self.tick,
            "seq_rx_start": int(p.get("rx", False)),
            "seq_rx_rin_bank": self.rin["fill"],
            "seq_rx_sin_bank": self.sin["fill"],
            "seq_apply_start": int("apply" in p),
            "seq_hist_start": int("hist" in p),
            "seq_process_start": int(p.get("process", False)),
            "seq_process_sin_bank": self.sin["proc"],
            "seq_boundary_start": int(p.get("boundary", False)),
            "seq_quantum_end": int(self.q_end),
            "seq_frame_lost": int(self.frame_lost),
            "seq_phase": self.phase,
            "seq_pending": int(self.pending),
            "seq_overrun": int(p.get("overrun", False)),
            "seq_lost": int(p.get("lost", False)),
        }

    def start_details(self):
        """Bank and kind outputs that are only meaningful with a pulse."""
        d = {}
        if "apply" in self.pulses:
            d["seq_apply_rin_bank"] = self.pulses["apply"]
        if "hist" in self.pulses:
            kind, bank = self.pulses["hist"]
            d["seq_hist_kind"] = kind
            if kind != SILENT:
                d["seq_hist_rin_bank"] = bank
        return d

    # -------------------------------------------------------------------------
    # One clock
    # -------------------------------------------------------------------------
    def step(self, init_busy, frame_cycles, quantum_frames, done):
        tick = self.tick
        pulses = {}

        # Timer
        if init_busy:
            self.running, next_tick, self.count = False, 0, 0
        elif not self.running or self.count == 0:
            self.running, next_tick = True, 1
            self.count = (frame_cycles - 1) & 0xFFFFF
        else:
            next_tick = 0
            self.count -= 1

        rx_complete = not self.rx_req and (not self.rx_busy or done["rx"])
        idle = self.step_name == "idle"
        boundary_end = self.step_name == "boundary" and done["boundary"]
        stale = tick and not rx_complete
        fresh = tick and rx_complete and idle and not self.pending
        held = tick and rx_complete and not idle and not self.pending
        lost = tick and rx_complete and self.pending
        take_pending = self.pending and not tick and (boundary_end or idle)
        self.last_kind = None
        if held:
            self.last_kind = "held"
        elif lost:
            self.last_kind = "lost"
        elif stale:
            self.last_kind = "stale"
        elif fresh:
            self.last_kind = "fresh"

        # csr passes, reception first
        rin_busy = (self.proc_rin_busy and self.rin["proc"] == self.rin["fill"]) or \
                   (self.cm["kept"] is not None and
                    self.cm["kept"] == self.rin["fill"])
        sin_busy = self.proc_sin_busy and self.sin["proc"] == self.sin["fill"]
        apply_running = self.step_name in ("kept_apply_wt", "frame_apply_wt")
        rx_ready = self.rx_req and not rin_busy and not sin_busy
        rx_go = rx_ready and not apply_running
        apply_ok = not self.rx_busy and not rx_ready

        if rx_go:
            self.rx_req, self.rx_busy = False, True
            pulses["rx"] = True
        elif self.rx_busy and done["rx"]:
            self.rx_busy = False

        if held:
            pulses["overrun"] = True
        if lost or stale:
            pulses["lost"] = True

        # Ticks and banks
        acc = self.acc
        if stale and self.pending:
            # lost after the ready period, so it belongs to the next COMMIT
            self.post_silent = min(self.post_silent + 1, SILENT_MAX)
        elif stale:
            acc["lost"] = True
            acc["silent"] = min(acc["silent"] + 1, SILENT_MAX)
        if held:
            self.pending = True
            self.rin["ready"], self.rin["fill"] = \
                self.rin["fill"], third(self.rin["fill"], self.rin["proc"])
            self.sin["ready"], self.sin["fill"] = \
                self.sin["fill"], third(self.sin["fill"], self.sin["proc"])
            self.rx_req = True
        if lost:
            acc["lost"] = True
            self.sin["ready"], self.sin["fill"] = self.sin["fill"], self.sin["ready"]
            old_ready, old_fill = self.rin["ready"], self.rin["fill"]
            self.rin["ready"] = old_fill
            if acc["kept"] is not None or acc["silent"]:
                self.rin["fill"] = old_ready
                acc["silent"] = min(acc["silent"] + 1 + self.post_silent,
                                    SILENT_MAX)
            else:
                acc["kept"] = old_ready
                self.rin["fill"] = third(old_ready, old_fill)
                acc["silent"] = self.post_silent
            self.post_silent = 0
            self.rx_req = True

        # COMMIT, PROCESS and BOUNDARY steps
        s = self.step_name
        nxt = s
        if s == "idle":
            if fresh or take_pending:
                nxt, self.phase = "kept_apply", COMMIT
        elif s == "kept_apply":
            if self.cm["kept"] is None:
                nxt = "silent"
            elif apply_ok:
                pulses["apply"] = self.cm["kept"]
                nxt = "kept_apply_wt"
        elif s == "kept_apply_wt":
            if done["apply"]:
                pulses["hist"] = (LOST, self.cm["kept"])
                nxt = "kept_hist_wt"
        elif s == "kept_hist_wt":
            if done["hist"]:
                self.cm["kept"] = None
                nxt = "silent"
        elif s == "silent":
            if self.cm["silent"]:
                pulses["hist"] = (SILENT, self.rin["proc"])
                self.cm["silent"] -= 1
                nxt = "silent_wt"
            else:
                nxt = "frame_apply"
        elif s == "silent_wt":
            if done["hist"]:
                nxt = "silent"
        elif s == "frame_apply":
            if apply_ok:
                pulses["apply"] = self.rin["proc"]
                nxt = "frame_apply_wt"
        elif s == "frame_apply_wt":
            if done["apply"]:
                pulses["hist"] = (FRAME, self.rin["proc"])
                nxt = "frame_hist_wt"
        elif s == "frame_hist_wt":
            if done["hist"]:
                self.proc_rin_busy = False
                pulses["process"] = True
                nxt, self.phase = "process", PROCESS
        elif s == "process":
            if done["process"]:
                self.proc_sin_busy = False
                pulses["boundary"] = True
                nxt, self.phase = "boundary", BOUNDARY
                if self.q_count == 0:
                    self.q_len = quantum_frames
                self.q_end = self.q_count + 1 >= self.q_len
        elif s == "boundary":
            if done["boundary"]:
                self.frame_lost = False
                self.q_count = 0 if self.q_end else self.q_count + 1
                self.q_end = False
                if take_pending:
                    nxt, self.phase = "kept_apply", COMMIT
                else:
                    nxt, self.phase = "idle", IDLE
        self.step_name = nxt

        # Take a tick
        if fresh or take_pending:
            self.proc_rin_busy = self.proc_sin_busy = True
            self.cm = {"kept": acc["kept"], "silent": acc["silent"]}
            self.frame_lost = acc["lost"]
            self.acc = {"kept": None, "silent": self.post_silent,
                        "lost": self.post_silent > 0}
            self.post_silent = 0
        if fresh:
            old_proc_rin, old_proc_sin = self.rin["proc"], self.sin["proc"]
            self.rin["proc"] = self.rin["fill"]
            self.rin["fill"] = third(self.rin["fill"], old_proc_rin)
            self.sin["proc"] = self.sin["fill"]
            self.sin["fill"] = third(self.sin["fill"], old_proc_sin)
            self.rx_req = True
        if take_pending:
            self.pending = False
            self.rin["proc"] = self.rin["ready"]
            self.sin["proc"] = self.sin["ready"]

        self.tick = next_tick
        self.pulses = pulses
