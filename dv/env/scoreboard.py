"""Scoreboard: every port handshake goes to the reference model, which holds the expectations."""

from pyuvm import uvm_subscriber

from env.latency import RequestTimes
from model.ref_model import RefModel


class Scoreboard(uvm_subscriber):
    def build_phase(self):
        self.model = None
        self.last_activity = 0
        self.handshakes = 0

    def start(self, address_map, num_ports, interleave_disabled=(), monitor=None,
              initial=None):
        self.model = RefModel(address_map, num_ports, interleave_disabled,
                              log=self.logger, initial=initial)
        self.times = RequestTimes(monitor, num_ports) if monitor is not None else None

    def write(self, event):
        model = self.model
        fields = event.fields
        self.last_activity = event.cycle
        self.handshakes += 1
        if self.times is not None:
            self.times.event(event)
        if event.kind == "aw":
            model.aw(event.cycle, event.port, fields["ax"])
        elif event.kind == "w":
            model.w(event.cycle, event.port, fields["data"], fields["strb"], fields["last"])
        elif event.kind == "b":
            model.b(event.cycle, event.port, fields["id"], fields["resp"])
        elif event.kind == "ar":
            model.ar(event.cycle, event.port, fields["ax"])
        else:
            model.r(event.cycle, event.port, fields["id"], fields["data"], fields["resp"],
                    fields["last"])
