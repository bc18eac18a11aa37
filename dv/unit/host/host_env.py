"""Testbench environment for the host registers and the dispatcher.

Register addresses and codes come from the shared register map. The struct layouts mirror the
unit ports of the shared package (most significant field first).
"""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from env.fields import pack as pack_fields
from env.fields import unpack as unpack_fields
from env.fields import width  # noqa: F401
from env.regs import *  # noqa: F401,F403

CLOCK_PERIOD_PS = CORE_PERIOD_PS

# Block bases of the register map
FE_AGC_MAG = fe_agc_mag(0)
FE_AGC_SAT = fe_agc_sat(0)
FE_DC = fe_dc(0)
RING_BASE = ring_reg(0, 0)
RING_STRIDE = ring_reg(1, 0) - RING_BASE
CHAN_STATUS = chan_status(0)
CHAN_LOSS = chan_loss(0)

# Band 2's registers, which have addresses of their own
FE_AGC_MAG_B2 = 0x180
FE_AGC_SAT_B2 = 0x184
FE_DC_B2 = 0x188

# Error bits of the loop and bit-sync inputs
ERR_LOOP_INPUT_LOST = 13
ERR_BSYNC_INPUT_LOST = 14

# Opcodes under the names the host tests use
CHAN_CODE = OP_CHAN_CODE
CHAN_START = OP_CHAN_START
CHAN_STOP = OP_CHAN_STOP
CHAN_UPDATE = OP_CHAN_UPDATE
CHAN_LOOP = OP_CHAN_LOOP
CODE_LOAD = OP_CODE_LOAD
SECONDARY_LOAD = OP_SECONDARY_LOAD
LEGENDRE_BUILD = OP_LEGENDRE_BUILD
ACQ = OP_ACQ
BITSYNC = OP_BITSYNC
SECONDARY_SEARCH = OP_SECONDARY_SEARCH
EPOCH = OP_EPOCH
PPS = OP_PPS

# Unit operations
CODENG_SETUP = 0
CODENG_TEARDOWN = 1
CHAN_OP_START = 0
CHAN_OP_STOP = 1
CHAN_OP_UPDATE = 2
LOSS_DUMP = 0
LOSS_RING_COPY = 1
LOSS_MEAS = 2
LOSS_MEAS_OVERFLOW = 3

CODE_CFG = [("code_type", 2), ("boc", 2), ("sec_enable", 1), ("sec_slot", 2), ("a_stages", 5),
            ("b_stages", 5), ("b_enable", 1), ("length", 17), ("a_taps", 17), ("a_init", 17),
            ("b_taps", 17), ("b_init", 17), ("a_short", 17), ("b_short", 17)]
CODENG_CMD = [("op", 2), ("channel", 7), ("gen", 4), ("cfg", CODE_CFG), ("first_chip", 17)]
UPDATE_MASK = [("carrier_rate", 1), ("code_rate", 1), ("spacing", 1), ("dump_periods", 1),
               ("sec_index", 1), ("loop", 1)]
CHAN_CMD = [("op", 2), ("channel", 7), ("gen", 4), ("tag", 8), ("mask", UPDATE_MASK), ("band", 2),
            ("loop_enable", 1), ("spacing", 4), ("dump_periods", 8), ("boc", 2), ("sec_enable", 1),
            ("sec_slot", 2), ("sec_length_m1", 11), ("sec_index", 11), ("length", 17),
            ("start_chip", 17), ("carrier_rate", 32), ("code_rate", 32), ("code_fraction", 32),
            ("carrier_phase", 32), ("start_count", 64)]
EVENT = [("event_type", 8), ("channel", 7), ("word1", 32), ("words23", 64)]
EPOCH_CFG = [("valid", 1), ("period", 64), ("first", 64)]
PPS_CFG = [("valid", 1), ("first", 64), ("phase", 4), ("period", 32), ("width", 16)]
RING_CFG = [("enable", 1), ("size_log2", 4), ("copy_offset", 16), ("base", 64),
            ("coalesce_count", 16), ("coalesce_timeout", 16), ("read_index", 32)]
RING_STATUS = [("write_index", 32), ("fail_count", 32), ("last_fail", 32), ("full", 1),
               ("dropped", 4)]
CHAN_STATUS_T = [("active", 1), ("gen", 4), ("tag", 8)]
LOSS = [("count", 3), ("kind", 2), ("channel", 7), ("gen", 4)]
ACQ_JOB = [("number", 16), ("job_id", 8), ("band", 2), ("capture", 1), ("coh_m1", 4),
           ("noncoh", 8), ("first_bin_hz", 32), ("bin_step_hz", 16), ("bin_count", 7),
           ("chips_per_ms", 14), ("lo_rate", 32), ("start_count", 64), ("code", CODE_CFG)]
WEIL_CMD = [("op", 1), ("slot", 7), ("prime", 14), ("chips", 20)]
LOOP_SETTINGS = [("enable", 1), ("third_order", 1), ("pilot", 1), ("fll", 1), ("cn0_window", 8),
                 ("k1", 32), ("k2", 32), ("k3", 32), ("f1", 32), ("f2", 32), ("d1", 32),
                 ("phase_lock_threshold", 8), ("code_lock_threshold", 8), ("aiding_ratio", 16)]
LOOP_CMD = [("op", 2), ("channel", 7), ("gen", 4), ("tag", 8), ("loop_enable", 1),
            ("settings_bind", 1), ("carrier_set", 1), ("code_set", 1),
            ("carrier_rate", 32), ("code_rate", 32), ("settings", LOOP_SETTINGS)]
BSYNC_CMD = [("op", 2), ("channel", 7), ("gen", 4), ("sample_count", 64), ("tint3", 1),
             ("ppb_m1", 6), ("margin", 16), ("min_sums", 16), ("max_sums", 16), ("apply", 1),
             ("periods", 12), ("sec_slot", 2), ("sec_length_m1", 11)]

# Operations of the new units
WEIL_OP_LOAD = 0
WEIL_OP_BUILD = 1
LOOP_OP_START = 0
LOOP_OP_STOP = 1
LOOP_OP_STAGE = 2
LOOP_OP_BIND = 3
BSYNC_OP_START = 0
BSYNC_OP_SEARCH = 1
BSYNC_OP_STOP = 2


# Take the value first, as the register and dispatcher tests call these
def unpack(value, layout):
    return unpack_fields(layout, value)


def pack(fields, layout):
    return pack_fields(layout, fields)


class HostEnv:
    """Clock, reset, AXI4-Lite master and stubs for az_corr, az_codeng, az_dma and the events queue."""

    def __init__(self, dut, seed=1, master=True):
        self.dut = dut
        self.master = master
        self.rng = random.Random(seed)
        self.codeng_cmds = []
        self.chan_cmds = []
        self.events = []
        self.sec_writes = []
        self.epoch_cfgs = []
        self.pps_cfgs = []
        self.rd_cmds = []
        self.order = []
        self.memory = {}
        self.read_error_address = None
        self.codeng_ready_rate = 1.0
        self.corr_ready_rate = 1.0
        self.event_ready = True
        self.done_delay = 20
        self.start_status_delay = 1
        self.stop_status_delay = 1
        self.acq_jobs = []
        self.weil_cmds = []
        self.loads = []
        self.loop_cmds = []
        self.bsync_cmds = []
        self.unit_ready_rate = 1.0
        self.load_ready_rate = 1.0
        self.weil_done_delay = 30
        self.weil_done_error = False
        self.weil_done_early = False
        self.acq_pending = []
        self.status = [dict(active=0, gen=0, tag=0) for _ in range(NUM_CHANNELS)]
        self.cycle = 0

    async def start(self):
        dut = self.dut

        # Give the reset a falling edge before the first clock, whatever the start state
        dut.core_rst_ni.value = 1
        self.drive_defaults()
        await Timer(1, unit="ns")
        dut.core_rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.core_clk_i, CLOCK_PERIOD_PS, unit="ps").start())
        self.num_bands = int(dut.num_bands_o.value)
        units = int(dut.units_o.value)
        self.has_weil, self.has_loop, self.has_acq, self.has_bsync = (
            bool(units >> k & 1) for k in range(4))
        if self.master:
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.core_clk_i,
                                      dut.core_rst_ni, reset_active_level=False)
            logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)
        else:
            for name in ["awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready",
                         "araddr", "arprot", "arvalid", "rready"]:
                getattr(dut, "s_axil_" + name).value = 0
        await self.reset()
        cocotb.start_soon(self.run_stubs())

    def drive_defaults(self):
        dut = self.dut
        for name in ["running_i", "gap_i", "discontinuity_i", "agc_mag0_i", "agc_mag1_i",
                     "agc_mag2_i", "agc_sat0_i", "agc_sat1_i", "agc_sat2_i", "dc0_i", "dc1_i",
                     "dc2_i", "sample_count_i", "slot_phase_i",
                     "epoch_count_i", "time_mark_count_i", "time_mark_phase_i", "pps_irq_i",
                     "time_mark_irq_i", "ring_status_i", "ring_irq_i", "ring_error_i",
                     "events_lost_i", "chan_status_i", "phase_lock_i", "code_lock_i",
                     "bsync_running_i", "cn0_i", "corr_loss_valid_i", "corr_loss_i",
                     "dma_loss_valid_i", "dma_loss_i", "late_start_i", "loop_input_lost_i",
                     "bsync_input_lost_i", "acq_busy_i", "refill_max_i", "codeng_cmd_ready_i",
                     "codeng_cmd_done_i", "chan_cmd_ready_i", "rd_cmd_ready_i", "rd_data_valid_i",
                     "rd_data_i", "rd_data_last_i", "rd_data_error_i", "ev_ready_i",
                     "acq_job_ready_i", "acq_queue_full_i", "weil_cmd_ready_i", "weil_done_i",
                     "weil_done_error_i", "load_ready_i", "loop_cmd_ready_i",
                     "bsync_cmd_ready_i", "bsync_slots_full_i", "bsync_search_busy_i"]:
            getattr(dut, name).value = 0

    async def reset(self, cycles=4):
        dut = self.dut
        await FallingEdge(dut.core_clk_i)
        dut.core_rst_ni.value = 0
        self.status = [dict(active=0, gen=0, tag=0) for _ in range(NUM_CHANNELS)]
        self.drive_status()
        await ClockCycles(dut.core_clk_i, cycles)
        await FallingEdge(dut.core_clk_i)
        dut.core_rst_ni.value = 1
        await ClockCycles(dut.core_clk_i, 3)

    def drive_status(self):
        value = 0
        for c in reversed(range(NUM_CHANNELS)):
            value = (value << 13) | pack(self.status[c], CHAN_STATUS_T)
        self.dut.chan_status_i.value = value

    async def run_stubs(self):
        """Act for the units, deciding every handshake at the falling edge before the clock edge."""
        dut = self.dut
        done_countdown = []
        read_beats = []
        status_updates = []
        weil_done = []
        offered = False
        while True:
            await FallingEdge(dut.core_clk_i)
            self.cycle += 1
            if not int(dut.core_rst_ni.value):
                done_countdown.clear()
                read_beats.clear()
                status_updates.clear()
                weil_done.clear()
                offered = False
                dut.rd_data_valid_i.value = 0
                dut.weil_done_i.value = 0
                dut.codeng_cmd_done_i.value = 0
                continue

            # Return the code engine's completions in order
            done = bool(done_countdown) and done_countdown[0] <= self.cycle
            if done:
                done_countdown.pop(0)
            dut.codeng_cmd_done_i.value = int(done)

            # Apply correlator status changes
            for update in [u for u in status_updates if u[0] <= self.cycle]:
                status_updates.remove(update)
                self.status[update[1]] = update[2]
                self.drive_status()

            # Take code engine commands
            ready = self.rng.random() < self.codeng_ready_rate
            dut.codeng_cmd_ready_i.value = int(ready)
            if ready and int(dut.codeng_cmd_valid_o.value):
                command = unpack(int(dut.codeng_cmd_o.value), CODENG_CMD)
                self.codeng_cmds.append(command)
                self.order.append(("codeng", command["op"], command["channel"]))
                done_countdown.append(self.cycle + self.done_delay)

            # Take correlator commands
            ready = self.rng.random() < self.corr_ready_rate
            dut.chan_cmd_ready_i.value = int(ready)
            if ready and int(dut.chan_cmd_valid_o.value):
                command = unpack(int(dut.chan_cmd_o.value), CHAN_CMD)
                self.chan_cmds.append(command)
                self.order.append(("corr", command["op"], command["channel"]))
                channel = command["channel"]
                if command["op"] == CHAN_OP_START:
                    status_updates.append((self.cycle + self.start_status_delay, channel,
                                           dict(active=1, gen=command["gen"], tag=0)))
                elif command["op"] == CHAN_OP_STOP:
                    status_updates.append((self.cycle + self.stop_status_delay, channel,
                                           dict(self.status[channel], active=0)))

            # Serve memory reads
            dut.rd_cmd_ready_i.value = 1
            if int(dut.rd_cmd_valid_o.value):
                address = int(dut.rd_cmd_addr_o.value)
                words = int(dut.rd_cmd_words_o.value)
                self.rd_cmds.append((address, words))
                error = self.read_error_address == address
                for k in range(words):
                    read_beats.append((self.cycle + 4, self.memory.get(address + 8 * k, 0),
                                       k == words - 1, error and k == words - 1))
            # Offer the next read beat and hold it until it is taken
            if not offered:
                if read_beats and read_beats[0][0] <= self.cycle and self.rng.random() < 0.7:
                    _, data, last, error = read_beats[0]
                    dut.rd_data_valid_i.value = 1
                    dut.rd_data_i.value = data
                    dut.rd_data_last_i.value = int(last)
                    dut.rd_data_error_i.value = int(error)
                    offered = True
                else:
                    dut.rd_data_valid_i.value = 0
                    dut.rd_data_last_i.value = 0
                    dut.rd_data_error_i.value = 0

            # Take code RAM commands and load words, and report completion
            ready = self.rng.random() < self.unit_ready_rate
            dut.weil_cmd_ready_i.value = int(ready)
            if ready and int(dut.weil_cmd_valid_o.value):
                command = unpack(int(dut.weil_cmd_o.value), WEIL_CMD)
                self.weil_cmds.append(command)
                self.order.append(("weil", command["op"], command["slot"]))
                if command["op"] == WEIL_OP_BUILD or self.weil_done_early:
                    weil_done.append(self.cycle + self.weil_done_delay)
            dut.load_ready_i.value = int(self.rng.random() < self.load_ready_rate)
            done = bool(weil_done) and weil_done[0] <= self.cycle
            if done:
                weil_done.pop(0)
                self.order.append(("weil_done",))
            dut.weil_done_i.value = int(done)
            dut.weil_done_error_i.value = int(done and self.weil_done_error)

            # Take loop, bit-sync and acquisition commands
            ready = self.rng.random() < self.unit_ready_rate
            dut.loop_cmd_ready_i.value = int(ready)
            if ready and int(dut.loop_cmd_valid_o.value):
                command = unpack(int(dut.loop_cmd_o.value), LOOP_CMD)
                self.loop_cmds.append(command)
                self.order.append(("loop", command["op"], command["channel"]))
            ready = self.rng.random() < self.unit_ready_rate
            dut.bsync_cmd_ready_i.value = int(ready)
            if ready and int(dut.bsync_cmd_valid_o.value):
                command = unpack(int(dut.bsync_cmd_o.value), BSYNC_CMD)
                self.bsync_cmds.append(command)
                self.order.append(("bsync", command["op"], command["channel"]))
            ready = self.rng.random() < self.unit_ready_rate
            dut.acq_job_ready_i.value = int(ready)
            if ready and int(dut.acq_job_valid_o.value):
                job = unpack(int(dut.acq_job_o.value), ACQ_JOB)
                self.acq_jobs.append(job)
                self.order.append(("acq", job["job_id"]))

            # Record secondary writes and time base programming
            if int(dut.sec_wr_valid_o.value):
                self.sec_writes.append((int(dut.sec_wr_slot_o.value), int(dut.sec_wr_word_o.value),
                                        int(dut.sec_wr_data_o.value)))
            if int(dut.epoch_cfg_valid_o.value):
                self.epoch_cfgs.append(unpack(int(dut.epoch_cfg_o.value), EPOCH_CFG))
            if int(dut.pps_cfg_valid_o.value):
                self.pps_cfgs.append(unpack(int(dut.pps_cfg_o.value), PPS_CFG))

            # Accept events
            dut.ev_ready_i.value = int(self.event_ready)
            if self.event_ready and int(dut.ev_valid_o.value):
                self.events.append(unpack(int(dut.ev_o.value), EVENT))

            # See whether the beat on offer goes in at the next edge, once the inputs have settled
            await ReadOnly()
            if offered and int(dut.rd_data_ready_o.value):
                read_beats.pop(0)
                offered = False
                if int(dut.load_valid_o.value):
                    word = (int(dut.load_data_o.value), int(dut.load_last_o.value),
                            int(dut.load_error_o.value))
                    self.loads.append(word)
                    if word[1] and not self.weil_done_early:
                        weil_done.append(self.cycle + 1 + self.weil_done_delay)

    # Register access
    async def read(self, address):
        response = await self.axil.read(address, 4)
        assert int(response.resp) == 0, f"read of {address:#x} answered {response.resp}"
        return int.from_bytes(response.data, "little")

    async def write(self, address, value, strobes=0xF):
        """Write the enabled byte lanes (one contiguous run) and return the response code."""
        lanes = [lane for lane in range(4) if (strobes >> lane) & 1]
        assert lanes == list(range(lanes[0], lanes[-1] + 1)), "lanes must be contiguous"
        data = value.to_bytes(4, "little")[lanes[0]:lanes[-1] + 1]
        response = await self.axil.write(address + lanes[0], data)
        return int(response.resp)

    async def command(self, opcode, args=None):
        """Write the argument words and push the opcode; return the write response."""
        for index, word in enumerate(args or []):
            await self.write(CMD_ARG0 + 4 * index, word)
        return await self.write(CMD_OPCODE, opcode)

    async def idle(self, timeout=5000):
        """Wait until the FIFO is empty and the dispatcher idle."""
        for _ in range(timeout // 50):
            status = await self.read(STATUS)
            if (status >> 1) & 0x7F == 0:
                await ClockCycles(self.dut.core_clk_i, 10)
                return
            await ClockCycles(self.dut.core_clk_i, 50)
        raise AssertionError("dispatcher did not become idle")

    async def pulse(self, signal, value=1):
        await FallingEdge(self.dut.core_clk_i)
        signal.value = value
        await FallingEdge(self.dut.core_clk_i)
        signal.value = 0
