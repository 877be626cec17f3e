# =============================================================================
# tb_adapt_capacity.py
# Engine cycles per channel-frame and slot-frame
# =============================================================================

import os

import cocotb

from adapt_env import EchoCall, open_env, short_path

FG_TARGET = 560
BG_TARGET = 1100


def engine_rows(busy, copy, periods, column):
    """(period, busy cycles, copy engine cycles of that period, units) for
    every busy pulse of one engine. column selects the channel or slot count
    of the period."""
    copies = {}
    for ticks, cycles in copy:
        copies[ticks - 1] = copies.get(ticks - 1, 0) + cycles
    rows = []
    for ticks, cycles in busy:
        number = ticks - 1
        units = periods[number][column]
        if units:
            rows.append((number, cycles, copies.get(number, 0), units))
    return rows


@cocotb.test()
async def test_capacity(dut):
    frames = int(os.environ.get("ADAPT_FRAMES", "40"))
    strict = os.environ.get("CAPACITY_STRICT", "1") == "1"
    fg_charged = os.environ.get("FG_CHARGED", "0") == "1"
    ipnlms = os.environ.get("IPNLMS", "0") == "1"
    env = await open_env(dut)
    env.watch_busy()

    # Loose conditions and D = 1 so that transfers come early at 1,024 taps
    rng = env.numpy_rng
    for channel in range(env.num_channels):
        call = EchoCall(rng, frames + 8, short_path(rng, env.num_taps, max_delay=64))
        await env.start_call(channel, call, msel=0, theta=255, gamma=255, qualify=1,
                             ipnlms=ipnlms)
    await env.wait_tick()
    await env.run_echo(frames, check_every=4)
    await env.settle()
    await env.check_adaptation()

    model = env.model
    transfers = sum(len(output.transfers) for output in model.outputs)
    fg_rows = engine_rows(env.busy["fg"], env.busy["copy"], model.periods, 1)
    bg_rows = engine_rows(env.busy["bg"], env.busy["copy"], model.periods, 2)
    assert fg_rows and bg_rows, "no busy pulse was seen"
    assert transfers, "the run had no transfer"

    # Copy traffic runs in BOUNDARY. It is either spread over the run or
    # charged in full to the frame whose BOUNDARY carries it.
    copies = sum(cycles for _, cycles in env.busy["copy"])
    report = [f"{env.num_channels} {'IPNLMS' if ipnlms else 'NLMS'} channels, "
              f"{env.num_taps} taps, {len(fg_rows)} periods, "
              f"{transfers} transfers, {copies} copy engine cycles",
              f"{'':24}{'average':>9}{'worst':>9}{'spread':>9}{'charged':>9}{'target':>8}"]
    worst = {}
    for name, rows, target in (("FG per channel-frame", fg_rows, FG_TARGET),
                               ("BG per slot-frame", bg_rows, BG_TARGET)):
        plain = [cycles / units for _, cycles, _, units in rows]
        spread = max(plain) + copies / sum(units for _, _, _, units in rows)
        charged = max(rows, key=lambda row: (row[1] + row[2]) / row[3])
        charged_value = (charged[1] + charged[2]) / charged[3]
        worst[name] = (spread, charged_value, target)
        report.append(f"{name:24}{sum(plain) / len(plain):9.1f}{max(plain):9.1f}"
                      f"{spread:9.1f}{charged_value:9.1f}{target:8d}")
        report.append(f"{'':4}charged worst in period {charged[0]}: {charged[1]} busy and "
                      f"{charged[2]} copy cycles over {charged[3]}")
    dut._log.info("\n".join(report))

    # The foreground figure with the copies charged is checked on its own
    if strict:
        for name, (spread, charged, target) in worst.items():
            assert spread <= target, f"{name}: {spread:.1f} cycles with copies spread"
            if name.startswith("BG") or fg_charged:
                assert charged <= target, f"{name}: {charged:.1f} cycles with copies charged"
    dut._log.info(env.summary())
