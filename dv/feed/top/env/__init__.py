"""Top-level verification environment of the feed handler."""
