"""NoC bound calculator checks"""

import os
import re

import pytest

from noc.env.schedules import RESET_PERIOD, RESET_TABLE_WORDS, reset_schedule, shortest_schedule, uneven_schedule
from noc.model import bound_calc, schedule_search
from noc.model.mesh import EAST, LOCAL, Mesh, Schedule

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))))
PACKAGE = os.path.join(ROOT, "rtl", "noc", "bfy_noc_pkg.sv")
INTERFACE = os.path.join(ROOT, "doc", "noc", "interface.rst")


def spec_connection_table():
    """Request and response slots and bounds per connection, from the interface specification"""
    with open(INTERFACE, encoding="utf-8") as handle:
        text = handle.read()
    start = text.index(".. list-table:: Connections and the reset schedule")
    end = text.index("In the reset schedule no two slots", start)
    rows = re.split(r"\n   \* - ", text[start:end])[2:]
    table = {}
    for row in rows:
        cells = [cell.strip() for cell in re.split(r"\n     - ", row)]
        conn = int(cells[0])
        table[conn] = {
            "h": int(cells[6]), "D": int(cells[7]),
            "req_slots": [int(value) for value in cells[8].split(",")],
            "rsp_slots": [int(value) for value in cells[9].split(",")],
            "req_bound": int(cells[10]), "rsp_bound": int(cells[11]),
        }
    return table


def package_bounds():
    with open(PACKAGE, encoding="utf-8") as handle:
        text = handle.read()
    found = dict((int(flow), int(value)) for flow, value in re.findall(r"(\d+): 12'd(\d+)", text))
    return [found[flow] for flow in range(64)]


def package_tables():
    with open(PACKAGE, encoding="utf-8") as handle:
        text = handle.read()
    found = dict((int(node), int(value.replace("_", ""), 16))
                 for node, value in re.findall(r"(\d+): bfy_noc_table_t'\(128'h([0-9a-fA-F_]+)\)", text))
    return [found[node] for node in range(12)]


def test_reset_schedule_passes():
    assert bound_calc.check(reset_schedule()).passed


def test_reset_schedule_against_connection_table():
    schedule = reset_schedule()
    mesh = schedule.mesh
    table = spec_connection_table()
    assert len(table) == 32
    for conn, row in table.items():
        request, response = mesh.flow(conn, False), mesh.flow(conn, True)
        assert schedule.slots_of(request) == row["req_slots"], f"connection {conn}"
        assert schedule.slots_of(response) == row["rsp_slots"], f"connection {conn}"
        assert mesh.flow_delay(request) == row["D"] == mesh.flow_delay(response)
        assert bound_calc.flow_bound(schedule, request) == row["req_bound"], f"connection {conn} request bound"
        assert bound_calc.flow_bound(schedule, response) == row["rsp_bound"], f"connection {conn} response bound"


def test_package_reset_constants():
    """NOC_TABLE_RESET and NOC_BOUND_RESET of the package against the specification"""
    assert package_bounds() == bound_calc.bounds(reset_schedule())
    for node, value in enumerate(package_tables()):
        words = [(value >> (32 * word)) & 0xFFFFFFFF for word in range(4)]
        assert words == RESET_TABLE_WORDS[node], f"node {node}"


def test_reset_link_load():
    loads = bound_calc.link_loads(reset_schedule())
    assert max(loads.values()) == 24


def test_worked_example():
    composed = bound_calc.Composed(reset_schedule(), 5)
    assert (composed.b_req, composed.b_rsp, composed.delay, composed.gap, composed.hold) == (35, 25, 3, 11, 22)
    assert composed.read(235) == 322
    assert composed.write(227) == 299


def test_bound_definition_by_hand():
    """One slot per period: m-th slot lies m - 1 periods after the first"""
    mesh = Mesh()
    schedule = Schedule.empty(mesh, 10)
    flow = mesh.flow(0, False)
    schedule.assign(flow, 4)
    # eligible in the cycle of slot 4 itself: next slots 14, 24, 34 -> 30 + D
    assert bound_calc.worst_wait(schedule, flow) == (30, 4)
    assert bound_calc.flow_bound(schedule, flow) == 30 + 3
    schedule.assign(flow, 5)
    # slots 4, 5: eligible at 5 -> 14, 15, 24
    assert bound_calc.worst_wait(schedule, flow) == (19, 5)


def test_collision_reported_with_second_flit():
    mesh = Mesh()
    schedule = reset_schedule().copy()
    # q0 and q1 both send to channel 3 so that they meet on row 0: q0 slot s holds (1, east) at s + 2,
    # q1 slot s + 1 holds (1, east) at s + 2
    flow_q0 = mesh.flow(mesh.conn(0, 3), False)
    slot = schedule.slots_of(flow_q0)[0]
    node1 = mesh.req_node(1)
    schedule.tables[node1][slot + 1] = 3
    result = bound_calc.check(schedule)
    assert result.kind == bound_calc.CHECK_COLLISION
    assert (result.node, result.port) == (1, EAST)
    assert result.slot in (slot, slot + 1)


@pytest.mark.parametrize("response", [False, True])
def test_missing_direction(response):
    schedule = reset_schedule().copy()
    mesh = schedule.mesh
    flow = mesh.flow(19, response)
    src, _, _ = mesh.flow_ends(flow)
    for slot in schedule.slots_of(flow):
        schedule.tables[src][slot] = None
    result = bound_calc.check(schedule)
    assert result.kind == (bound_calc.CHECK_NO_RESPONSE if response else bound_calc.CHECK_NO_REQUEST)
    assert result.conn == 19


def test_collision_before_missing_slot():
    schedule = reset_schedule().copy()
    mesh = schedule.mesh
    for slot in schedule.slots_of(mesh.flow(3, False)):
        schedule.tables[mesh.req_node(0)][slot] = None
    schedule.tables[mesh.req_node(0)][schedule.slots_of(mesh.flow(1, False))[0] + 1] = 1
    assert bound_calc.check(schedule).kind in (bound_calc.CHECK_COLLISION, bound_calc.CHECK_NO_REQUEST)


def test_uneven_and_shortest():
    uneven = uneven_schedule()
    assert bound_calc.check(uneven).passed
    counts = [len(uneven.slots_of(flow)) for flow in range(64)]
    assert sorted(set(counts)) == [1, 8]
    shortest, floor, impossible = shortest_schedule()
    assert bound_calc.check(shortest).passed
    assert shortest.period == floor == 8 and impossible == []
    assert all(len(shortest.slots_of(flow)) == 1 for flow in range(64))


def test_load_floor_is_eight():
    """Eight response flows share every memory node's table, so a period below 8 cannot exist"""
    mesh = Mesh()
    assert schedule_search.lower_bound_period(mesh) == 8
    with pytest.raises(schedule_search.SearchFailed):
        schedule_search.assign(mesh, 7, [1] * 64, node_limit=2_000)


def test_table_words_round_trip():
    schedule = reset_schedule()
    again = Schedule.from_words(schedule.mesh, RESET_PERIOD, [schedule.table_words(n) for n in range(12)])
    assert again.tables == schedule.tables


def test_occupancy_of_local_output():
    schedule = reset_schedule()
    mesh = schedule.mesh
    flow = mesh.flow(mesh.conn(0, 3), False)
    path = bound_calc.occupancy(schedule, flow, 2)
    assert path[0] == (0, EAST, 3)
    assert path[-1] == (7, LOCAL, 7)
