"""Supply switch model without a simulator."""

import random

import pytest

import llc_agents
from llc_power import PowerSwitches


class Pin:
    def __init__(self, value=0):
        self.value = value


class FakeDut:
    def __init__(self):
        self.way_power_req = Pin(0xFF)
        self.way_power_ack = Pin(0)


def run(switches, requests, first=0):
    """Step once per cycle with the request of each cycle and return the acks driven."""
    acks = []
    for cycle, request in enumerate(requests, start=first):
        acks.append(switches.step(cycle, request))
    return acks


def test_zero_delay_follows_in_the_next_cycle():
    switches = PowerSwitches(FakeDut(), 8, random.Random(3))
    switches.configure(rise=0, fall=0)
    switches.start()
    acks = run(switches, [0xFF, 0x7F, 0x7F, 0xFF, 0xFF])
    assert acks == [0xFF, 0x7F, 0x7F, 0xFF, 0xFF]
    assert switches.ack_at(1) == 0x7F and switches.ack_at(3) == 0xFF


def test_delays_come_from_the_ranges_and_a_returning_request_cancels_the_fall():
    switches = PowerSwitches(FakeDut(), 8, random.Random(5))
    switches.configure(rise=(3, 3), fall=(5, 5))
    acks = run(switches, [0x7F] * 8 + [0xFF] * 6)
    assert acks[:5] == [0xFF] * 5 and acks[5] == 0x7F
    assert acks[8:11] == [0x7F] * 3 and acks[11] == 0xFF
    switches = PowerSwitches(FakeDut(), 8, random.Random(5))
    switches.configure(fall=(5, 5))
    acks = run(switches, [0x7F] * 3 + [0xFF] * 6)
    assert acks == [0xFF] * 9 and switches.stats["cancelled"] == 1


def test_late_delays_and_per_way_settings():
    switches = PowerSwitches(FakeDut(), 8, random.Random(7))
    switches.configure(rise=0, fall=0)
    switches.configure(fall=(2, 2), way=3)
    switches.configure(late=1.0, late_range=(20, 20), way=5)
    acks = run(switches, [0xD7] * 25)
    assert [ack >> 3 & 1 for ack in acks[:4]] == [1, 1, 0, 0]
    assert [ack >> 5 & 1 for ack in acks[19:22]] == [1, 0, 0]
    assert switches.stats["late"] == 1


def test_reset_keeps_power_good_and_first_all_on_gives_w():
    switches = PowerSwitches(FakeDut(), 8, random.Random(9))
    switches.configure(rise=0, fall=0)
    for _ in range(8):
        switches.step(None, 0, in_reset=True)
    assert switches.ack == 0xFF
    switches.released()
    assert switches.first_all_on() == 66
    switches.hold(2, 0)
    run(switches, [0xFF] * 40, first=-1)
    switches.release(2)
    run(switches, [0xFF] * 5, first=39)
    assert switches.first_all_on() == 39 + 2 + 1 + 64


def test_power_good_held_high_with_the_supply_off_is_refused():
    switches = PowerSwitches(FakeDut(), 8, random.Random(11))
    switches.configure(rise=0, fall=0)
    run(switches, [0x7F] * 3)
    switches.hold(7, 1)
    with pytest.raises(llc_agents.TestbenchError, match="would rise while its request is low"):
        run(switches, [0x7F], first=3)


def test_fault_forces_power_good_and_restore_returns_it_to_the_supply():
    switches = PowerSwitches(FakeDut(), 8, random.Random(13))
    switches.configure(rise=0, fall=0)
    switches.fault(2, 0, cycle=3)
    switches.restore(2, cycle=6)
    acks = run(switches, [0xFF] * 8)
    assert [ack >> 2 & 1 for ack in acks] == [1, 1, 1, 0, 0, 0, 1, 1]
    assert switches.ack_at(3) == 0xFB and switches.stats["faults"] == 1 and not switches.faulty


def test_fault_may_raise_power_good_while_the_request_is_low():
    switches = PowerSwitches(FakeDut(), 8, random.Random(15))
    switches.configure(rise=0, fall=0)
    run(switches, [0x7F] * 3)
    switches.fault(7, 1, cycle=4)
    switches.restore(7, cycle=6)
    acks = run(switches, [0x7F] * 5, first=3)
    assert [ack >> 7 for ack in acks] == [0, 1, 1, 0, 0]
    assert switches.supply == 0x7F


def test_fault_through_a_request_fall_keeps_the_switch_following_its_request():
    switches = PowerSwitches(FakeDut(), 8, random.Random(17))
    switches.configure(rise=(2, 2), fall=0)
    switches.fault(5, 0, cycle=1)
    acks = run(switches, [0xFF] * 3 + [0xDF] * 3)
    switches.restore(5)
    acks += run(switches, [0xDF] * 2 + [0xFF] * 4, first=6)
    assert [ack >> 5 & 1 for ack in acks] == [1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1]
