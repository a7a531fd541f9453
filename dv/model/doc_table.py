"""RST list-tables for the study scripts' printed results."""


def list_table(header, rows, title=""):
    """A list-table with one header row; an empty cell leaves no trailing space."""
    lines = [f".. list-table:: {title}".rstrip(), "   :header-rows: 1", ""]
    for cells in [header] + list(rows):
        lines.append(f"   * - {cells[0]}")
        lines.extend(f"     - {cell}".rstrip() for cell in cells[1:])
    return "\n".join(lines)
