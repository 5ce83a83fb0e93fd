"""Finds a mutant's drawn line in the file as it stands now.

Edits since the draw move lines and can add lines with the same text, so the drawn line is
followed through a line diff of the drawn file against the current one. A drawn line that the
diff shows as changed or removed is gone.
"""

import difflib


def locate(drawn, current, number, old):
    """Index in current of line number (1-based) of drawn, or None when it is gone."""
    if number > len(drawn) or drawn[number - 1].strip() != old:
        return None
    index = number - 1
    matcher = difflib.SequenceMatcher(None, drawn, current, autojunk=False)
    for tag, a_start, a_end, b_start, _ in matcher.get_opcodes():
        if tag == "equal" and a_start <= index < a_end:
            return b_start + index - a_start
    return None
