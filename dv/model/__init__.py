# Reference model of the memory manager

from .geometry import LARGE, SMALL, Geometry, RxUser, cells_of, geometry_of, pack_rx_user, queue_of
from .admission import ClassProfile, Settings, Verdict
from .mmu import Delivery, Grant, MmuModel, ModelError

__all__ = [
    "ClassProfile",
    "LARGE",
    "SMALL",
    "Delivery",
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
