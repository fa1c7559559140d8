# Reference model of the memory manager

from .geometry import LARGE, SMALL, Geometry, RxUser, cells_of, geometry_of, pack_rx_user, queue_of
from .mmu import Delivery, Grant, MmuModel, ModelError, Verdict

__all__ = [
    "LARGE",
    "SMALL",
    "Delivery",
    "Geometry",
    "Grant",
    "MmuModel",
    "ModelError",
    "RxUser",
    "Verdict",
    "cells_of",
    "geometry_of",
    "pack_rx_user",
    "queue_of",
]
