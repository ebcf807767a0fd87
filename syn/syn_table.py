# ============================================================================
# syn_table.py : two-column tab tables of the syn folder
# ============================================================================


def read_table(path):
    """Rows of a key, tab, value table as a dictionary."""
    rows = {}
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 2:
                raise ValueError("unparsed line in {}: {}".format(path, line.rstrip()))
            if fields[0] in rows:
                raise ValueError("{} listed twice in {}".format(fields[0], path))
            rows[fields[0]] = fields[1]
    return rows
