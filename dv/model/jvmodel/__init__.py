"""Reference model of the Jacinth-VENC pixel pipeline."""
