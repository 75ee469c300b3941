# Test program files

import os


def write_program(out, slots, lines):
    """Write the slot schedule and the APB program of a directed test."""
    os.makedirs(out, exist_ok=True)
    for name, rows in (("slots.txt", slots), ("apb.txt", lines)):
        with open(os.path.join(out, name), "w") as handle:
            handle.write("\n".join(rows) + "\n")
