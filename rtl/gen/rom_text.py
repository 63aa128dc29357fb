"""Text helpers shared by the table generators."""


def case_items(items):
    """Case arms with their statements aligned in one column, as the formatter leaves them."""
    width = max(len(label) for label, _ in items) + 2
    return [f"      {(label + ':').ljust(width)}{statement}" for label, statement in items]
