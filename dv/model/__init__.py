# Reference model of the memory manager

from .geometry import LARGE, SMALL, Geometry, RxUser, cells_of, geometry_of, pack_rx_user, queue_of
from .admission import ClassProfile, Settings, Verdict
from .mmu import FLUSH_EFFECT_CYCLES, Delivery, Flush, Grant, MmuModel, ModelError

__all__ = [
    "ClassProfile",
    "LARGE",
    "SMALL",
    "Delivery",
    "FLUSH_EFFECT_CYCLES",
    "Flush",
    "Geometry",
    "Grant",
    "MmuModel",
    "ModelError",
    "RxUser",
    "Settings",
    "Verdict",
    "cells_of",
    "geometry_of",
    "pack_rx_user",
    "queue_of",
]
