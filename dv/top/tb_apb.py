import logging

from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotbext.apb import ApbMaster
from cocotbext.apb.constants import ApbProt, APBSlvErr
from cocotbext.apb.utils import resolve_x_int


class QuietApbMaster(ApbMaster):
    """APB master that sleeps while its queue is empty, with the bus timing of cocotbext-apb's own.

    The library's driver wakes at every rising edge to look at its queue, which costs more CPU than the
    design itself in a long closed-loop test. This one waits for a transfer to be queued and then for
    the next rising edge, which is the edge where the library would have started it, unless the
    transfer is queued from a task that runs at that edge ahead of the driver. Only a task that is
    already waiting for the next edge when the driver checks its queue can run ahead of it, so in that
    case the driver waits for the edge as the library does."""

    def __init__(self, bus, clock, **kwargs):
        self._queued = Event()
        super().__init__(bus, clock, **kwargs)

    def write_nowait(self, *args, **kwargs):
        super().write_nowait(*args, **kwargs)
        self._queued.set()

    def read_nowait(self, *args, **kwargs):
        tx_id = super().read_nowait(*args, **kwargs)
        self._queued.set()
        return tx_id

    async def _run(self):
        rising = RisingEdge(self.clock)
        falling = FallingEdge(self.clock)
        bus = self.bus
        while True:
            # IDLE
            # The waiters of an edge run in the order they started waiting, and cocotb 2.1 keeps them
            # in the trigger's _callbacks. Without that attribute the driver waits for every edge.
            if not self.queue_tx:
                self._queued.clear()
                if getattr(rising, "_callbacks", True):
                    await rising
                else:
                    await self._queued.wait()
                    await rising
                continue

            # SETUP
            write, addr, data, strb, prot, error_expected, device, tx_id = self.queue_tx.popleft()
            if addr < 0 or addr >= 2**self.address_width:
                raise ValueError("Address out of range")
            if device > len(bus.psel) - 1:
                raise ValueError(f"Trying to access a device, {device}, that is not available on the bus "
                                 f"{len(bus.psel) - 1}")
            logging_info = self.log.isEnabledFor(logging.INFO)
            bus.psel.value = 1 << device
            bus.paddr.value = addr
            extra_text = ""
            if self.pprot_present:
                bus.pprot.value = prot
                extra_text += f" prot: {prot}"
            apb = f"({device}) " if self.multi_device else ""
            if self.penable_present:
                bus.penable.value = 0
            if write:
                data = int.from_bytes(data, byteorder="little")
                if logging_info:
                    label = self.format_addr(addr, device)
                    self.log.info(f"Write {self._format_addr_col(label, apb)}: 0x{data:08x}{extra_text}")
                bus.pwdata.value = data & self.wdata_mask
                bus.pwrite.value = 1
                if self.pstrb_present:
                    bus.pstrb.value = self.strb_mask if strb == -1 else strb

            # ACCESS
            await rising
            if self.penable_present:
                bus.penable.value = 1
                await falling
            timeout = 0
            while not bus.pready.value:
                await falling
                if self.timeout_max != -1:
                    timeout += 1
                    if timeout >= self.timeout_max:
                        label = self.format_addr(addr, device)
                        self.log.info(f"Read  {self._format_addr_col(label, apb)}:{extra_text}")
                        raise TimeoutError(f"APB transaction timeout: pready not asserted within "
                                           f"{self.timeout_max} clock cycles (addr: {self.format_addr(addr, device)})")

            if self.pslverr_present:
                if bool(bus.pslverr.value) != error_expected:
                    message = "PSLVERR detected not expected!" if bus.pslverr.value else "PSLVERR expected not detected!"
                    if self.pprot_present:
                        message += f" PPROT - {ApbProt(bus.pprot.value).name}"
                    raise APBSlvErr(message)
            elif error_expected:
                raise APBSlvErr("Expecting an error, but there is no PLSVERR present in bus!")

            if not write:
                ret = resolve_x_int(bus.prdata)
                ret_slice = (ret >> (device * self.rwidth[device])) & self.rdata_mask[device]
                if logging_info:
                    label = self.format_addr(addr, device)
                    self.log.info(f"Read  {self._format_addr_col(label, apb)}: 0x{ret_slice:08x}{extra_text}")
                if data != b"":
                    expected = int.from_bytes(data, byteorder="little")
                    if expected != ret_slice:
                        bus.psel.value = 0
                        await rising
                        await rising
                        await rising
                        raise ValueError(f"Expected 0x{expected:08x} doesn't match returned 0x{ret_slice:08x}")
                self.queue_rx.append((ret_slice.to_bytes(self.rbytes[device], "little"), tx_id))

            if not self.queue_tx:
                self._idle.set()

            # RETURN TO IDLE
            await rising
            if self.penable_present:
                bus.penable.value = 0
            bus.psel.value = 0
            bus.paddr.value = 0
            if self.pprot_present:
                bus.pprot.value = 0
            bus.pwrite.value = 0
            bus.pwdata.value = 0
            if self.pstrb_present:
                bus.pstrb.value = 0
